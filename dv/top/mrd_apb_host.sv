// APB4 requester: blocking transfer tasks served by one bus process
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

  typedef enum int unsigned {
    CHECK_NONE,
    CHECK_OKAY,
    CHECK_ERROR,
    CHECK_VALUE
  } check_e;

  int unsigned transfers = 0;
  int unsigned failures = 0;
  int unsigned last_waits = 0;
  string first_failure = "";

  // Request and reply
  bit request_pending = 1'b0;
  bit request_write;
  logic [11:0] request_addr;
  logic [31:0] request_data;
  logic [3:0] request_strobe;
  check_e request_check;
  logic [31:0] request_expected;
  string request_what;
  bit reply_done = 1'b0;
  logic [31:0] reply_data;
  bit reply_slverr;

  function automatic void protocol_failure(string message);
    failures++;
    if (first_failure == "") first_failure = message;
    $display("apb: %s", message);
  endfunction

  // Every task is inlined at each call site, so the callers only fill in the
  // request and sleep on the falling edges. Waking on the clock rather than on
  // an event of the bus process resumes them in the same order against the
  // other processes as a transfer run in the calling process did.
  task automatic await_reply();
    reply_done = 1'b0;
    request_pending = 1'b1;
    do @(negedge i_clk); while (!reply_done);
  endtask

  // One task per transfer kind; the public calls below differ only in the check
  task automatic write_checked(input logic [11:0] addr, input logic [31:0] data,
                               input logic [3:0] strobe, input check_e check);
    request_write  = 1'b1;
    request_addr   = addr;
    request_data   = data;
    request_strobe = strobe;
    request_check  = check;
    await_reply();
  endtask

  task automatic read_checked(input logic [11:0] addr, input check_e check,
                              input logic [31:0] expected = '0, input string what = "");
    request_write    = 1'b0;
    request_addr     = addr;
    request_check    = check;
    request_expected = expected;
    request_what     = what;
    await_reply();
  endtask

  // Call at a falling edge: the setup phase is the cycle that starts now, and
  // the task returns at the falling edge after the completing rising edge.
  task automatic transfer(input bit write, input logic [11:0] addr, input logic [31:0] data,
                          input logic [3:0] strobe, output logic [31:0] rdata, output bit slverr);
    if (write) write_checked(addr, data, strobe, CHECK_NONE);
    else read_checked(addr, CHECK_NONE);
    rdata  = reply_data;
    slverr = reply_slverr;
  endtask

  task automatic write(input logic [11:0] addr, input logic [31:0] data,
                       input logic [3:0] strobe = 4'hF);
    write_checked(addr, data, strobe, CHECK_OKAY);
  endtask

  task automatic write_error(input logic [11:0] addr, input logic [31:0] data,
                             input logic [3:0] strobe = 4'hF);
    write_checked(addr, data, strobe, CHECK_ERROR);
  endtask

  task automatic read(input logic [11:0] addr, output logic [31:0] data);
    read_checked(addr, CHECK_OKAY);
    data = reply_data;
  endtask

  task automatic read_error(input logic [11:0] addr);
    read_checked(addr, CHECK_ERROR);
  endtask

  task automatic expect_read(input logic [11:0] addr, input logic [31:0] expected,
                             input string what = "");
    read_checked(addr, CHECK_VALUE, expected, what);
  endtask

  // Checks of a finished transfer, against the kind of call
  function automatic void check_reply(bit ready);
    string kind;
    kind = request_write ? "write" : "read";
    if (!ready) begin
      protocol_failure($sformatf("no PREADY for %s of 0x%03h", kind, request_addr));
      reply_slverr = 1'b1;
      reply_data   = '0;
    end else if ((request_write || reply_slverr) && reply_data != '0) begin
      protocol_failure($sformatf(
                       "PRDATA 0x%08h on a %s of 0x%03h%s",
                       reply_data,
                       kind,
                       request_addr,
                       reply_slverr ? " with PSLVERR" : ""
                       ));
    end

    case (request_check)
      CHECK_OKAY, CHECK_VALUE: begin
        if (reply_slverr && request_write)
          protocol_failure($sformatf(
                           "PSLVERR on write of 0x%08h to 0x%03h", request_data, request_addr));
        else if (reply_slverr)
          protocol_failure($sformatf("PSLVERR on read of 0x%03h", request_addr));
      end
      CHECK_ERROR: begin
        if (!reply_slverr && request_write)
          protocol_failure($sformatf(
                           "no PSLVERR on write of 0x%08h (strobe %b) to 0x%03h",
                           request_data,
                           request_strobe,
                           request_addr
                           ));
        else if (!reply_slverr)
          protocol_failure($sformatf("no PSLVERR on read of 0x%03h", request_addr));
      end
      default: ;
    endcase

    if (request_check == CHECK_VALUE && reply_data !== request_expected)
      protocol_failure($sformatf(
                       "read 0x%08h from 0x%03h%s, expected 0x%08h",
                       reply_data,
                       request_addr,
                       request_what == "" ? "" : {" (", request_what, ")"},
                       request_expected
                       ));
  endfunction

  // Bus process
  initial begin
    int unsigned waits;
    bit ready;

    o_psel = 1'b0;
    o_penable = 1'b0;
    o_pwrite = 1'b0;
    o_paddr = '0;
    o_pwdata = '0;
    o_pstrb = '0;
    o_pprot = '0;
    forever begin
      wait (request_pending);
      request_pending = 1'b0;

      // Setup
      o_psel = 1'b1;
      o_penable = 1'b0;
      o_pwrite = request_write;
      o_paddr = request_addr;
      o_pwdata = request_write ? request_data : $urandom;
      o_pstrb = request_write ? request_strobe : 4'h0;
      o_pprot = 3'($urandom);
      @(negedge i_clk);

      // Access, held until PREADY
      o_penable = 1'b1;
      waits = 0;
      ready = 1'b0;
      while (!ready && waits < WAIT_LIMIT) begin
        @(posedge i_clk);
        ready = i_pready;
        reply_data = i_prdata;
        reply_slverr = i_pslverr;
        if (!ready) waits++;
      end

      // The reply is complete at the rising edge, and the caller takes it at
      // the falling edge before this process deasserts the select
      transfers++;
      last_waits = waits;
      check_reply(ready);
      reply_done = 1'b1;
      @(negedge i_clk);
      o_psel = 1'b0;
      o_penable = 1'b0;
      o_pwrite = 1'b0;
    end
  end

endmodule
