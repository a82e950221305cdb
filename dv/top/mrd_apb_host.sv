// APB4 requester with blocking transfer tasks
module mrd_apb_host (
    input  logic        i_clk,
    output logic        o_psel,
    output logic        o_penable,
    output logic        o_pwrite,
    output logic [11:0] o_paddr,
    output logic [31:0] o_pwdata,
    output logic [ 3:0] o_pstrb,
    output logic [ 2:0] o_pprot,
    input  logic [31:0] i_prdata,
    input  logic        i_pready,
    input  logic        i_pslverr
);
  localparam int unsigned WAIT_LIMIT = 1024;

  int unsigned transfers = 0;
  int unsigned failures = 0;
  int unsigned last_waits = 0;
  string first_failure = "";

  initial begin
    o_psel = 1'b0;
    o_penable = 1'b0;
    o_pwrite = 1'b0;
    o_paddr = '0;
    o_pwdata = '0;
    o_pstrb = '0;
    o_pprot = '0;
  end

  function automatic void protocol_failure(string message);
    failures++;
    if (first_failure == "") first_failure = message;
    $display("apb: %s", message);
  endfunction

  // Call at a falling edge: the setup phase is the cycle that starts now, and
  // the task returns at the falling edge after the completing rising edge.
  task automatic transfer(input bit write, input logic [11:0] addr, input logic [31:0] data,
                          input logic [3:0] strobe, output logic [31:0] rdata, output bit slverr);
    int unsigned waits;
    bit ready;
    string kind;

    // Setup
    o_psel = 1'b1;
    o_penable = 1'b0;
    o_pwrite = write;
    o_paddr = addr;
    o_pwdata = write ? data : $urandom;
    o_pstrb = write ? strobe : 4'h0;
    o_pprot = 3'($urandom);
    @(negedge i_clk);

    // Access, held until PREADY
    o_penable = 1'b1;
    waits = 0;
    ready = 1'b0;
    while (!ready && waits < WAIT_LIMIT) begin
      @(posedge i_clk);
      ready  = i_pready;
      rdata  = i_prdata;
      slverr = i_pslverr;
      if (!ready) waits++;
    end
    @(negedge i_clk);
    o_psel = 1'b0;
    o_penable = 1'b0;
    o_pwrite = 1'b0;
    transfers++;
    last_waits = waits;

    kind = write ? "write" : "read";
    if (!ready) begin
      protocol_failure($sformatf("no PREADY for %s of 0x%03h", kind, addr));
      slverr = 1'b1;
      rdata  = '0;
    end else if ((write || slverr) && rdata != '0) begin
      protocol_failure($sformatf(
                       "PRDATA 0x%08h on a %s of 0x%03h%s",
                       rdata,
                       write ? "write" : "read",
                       addr,
                       slverr ? " with PSLVERR" : ""
                       ));
    end
  endtask

  task automatic write(input logic [11:0] addr, input logic [31:0] data,
                       input logic [3:0] strobe = 4'hF);
    // verilator lint_off UNUSEDSIGNAL
    logic [31:0] rdata;
    // verilator lint_on UNUSEDSIGNAL
    bit slverr;
    transfer(1'b1, addr, data, strobe, rdata, slverr);
    if (slverr) protocol_failure($sformatf("PSLVERR on write of 0x%08h to 0x%03h", data, addr));
  endtask

  task automatic read(input logic [11:0] addr, output logic [31:0] data);
    bit slverr;
    transfer(1'b0, addr, '0, 4'h0, data, slverr);
    if (slverr) protocol_failure($sformatf("PSLVERR on read of 0x%03h", addr));
  endtask

  task automatic write_error(input logic [11:0] addr, input logic [31:0] data,
                             input logic [3:0] strobe = 4'hF);
    // verilator lint_off UNUSEDSIGNAL
    logic [31:0] rdata;
    // verilator lint_on UNUSEDSIGNAL
    bit slverr;
    transfer(1'b1, addr, data, strobe, rdata, slverr);
    if (!slverr)
      protocol_failure($sformatf(
                       "no PSLVERR on write of 0x%08h (strobe %b) to 0x%03h", data, strobe, addr));
  endtask

  task automatic read_error(input logic [11:0] addr);
    // verilator lint_off UNUSEDSIGNAL
    logic [31:0] rdata;
    // verilator lint_on UNUSEDSIGNAL
    bit slverr;
    transfer(1'b0, addr, '0, 4'h0, rdata, slverr);
    if (!slverr) protocol_failure($sformatf("no PSLVERR on read of 0x%03h", addr));
  endtask

  task automatic expect_read(input logic [11:0] addr, input logic [31:0] expected,
                             input string what = "");
    logic [31:0] data;
    read(addr, data);
    if (data !== expected)
      protocol_failure($sformatf(
                       "read 0x%08h from 0x%03h%s, expected 0x%08h",
                       data,
                       addr,
                       what == "" ? "" : {" (", what, ")"},
                       expected
                       ));
  endtask

endmodule
