// mrd_fest with its busy flag and the ports of its capture RAMs brought out,
// for fv_mrd_fest_cap.
// Read with the RTL, so the hierarchical names resolve.
module fv_mrd_fest_probe
  import mrd_pkg::*;
  import mrd_fest_pkg::*;
#(
    parameter  int unsigned PARALLEL = 16,
    localparam int unsigned PAIRS    = PARALLEL / 2,
    localparam int unsigned ROW_W    = $clog2(FEST_N_MAX / PARALLEL)
) (
    input  logic                               i_clk,
    input  logic                               i_rst_n,
    input  logic                               i_valid,
    input  mrd_sym_t [PARALLEL-1:0]            i_x,
    input  mrd_sym_t [PARALLEL-1:0]            i_y,
    input  logic     [         1:0]            i_size,
    input  logic                               i_enable,
    input  logic     [    US_W-1:0]            i_interval_us,
    input  logic                               i_req,
    input  logic                               i_restart,
    output logic                               o_busy,
    output logic     [   PAIRS-1:0]            o_ram_en,
    output logic     [   PAIRS-1:0]            o_ram_we,
    output logic     [   PAIRS-1:0][ROW_W-1:0] o_ram_addr,
    output mrd_sym_t [   PAIRS-1:0][      1:0] o_ram_x,
    output mrd_sym_t [   PAIRS-1:0][      1:0] o_ram_y
);

  mrd_fest #(
      .PARALLEL(PARALLEL)
  ) u_dut (
      .i_clk        (i_clk),
      .i_rst_n      (i_rst_n),
      .i_valid      (i_valid),
      .i_x          (i_x),
      .i_y          (i_y),
      .i_size       (i_size),
      .i_enable     (i_enable),
      .i_interval_us(i_interval_us),
      .i_req        (i_req),
      .i_restart    (i_restart),
      .o_valid      (),
      .o_freq       (),
      .o_floor      (),
      .o_floor_event()
  );

  assign o_busy = u_dut.busy;

  for (genvar p = 0; p < PAIRS; p++) begin : g_pair
    assign o_ram_en[p]   = u_dut.u_cap.g_pair[p].en;
    assign o_ram_we[p]   = u_dut.u_cap.capture_r[p/u_dut.u_cap.GROUP_PAIRS];
    assign o_ram_addr[p] = u_dut.u_cap.g_pair[p].addr;
    assign o_ram_x[p]    = u_dut.u_cap.g_pair[p].wdata.x;
    assign o_ram_y[p]    = u_dut.u_cap.g_pair[p].wdata.y;
  end

endmodule
