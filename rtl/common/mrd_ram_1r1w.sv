// RAM wrapper with one read and one write port and one cycle of read latency
module mrd_ram_1r1w
  import mrd_ram_pkg::*;
#(
    parameter int unsigned WIDTH = 32,
    parameter int unsigned DEPTH = 64
) (
    input  logic                     i_clk,
    // Write port
    input  logic                     i_we,
    input  logic [$clog2(DEPTH)-1:0] i_waddr,
    input  logic [        WIDTH-1:0] i_wdata,
    // Read port
    input  logic                     i_re,
    input  logic [$clog2(DEPTH)-1:0] i_raddr,
    output logic [        WIDTH-1:0] o_rdata
);

  localparam bit USE_MACRO = ram_use_macro(WIDTH, DEPTH);

  // Under SYNTHESIS an array over RAM_FLOP_BITS is tiled with the ASAP7
  // fakeregfile macro that ram_macro() picks, with the write mask tied to
  // ones, and anything smaller stays flops. The macro modules are not in the
  // repository, so lint and elab never compile this branch and the flow reads
  // them from ADDITIONAL_LIBS.
  if (USE_MACRO) begin : g_macro
`ifdef SYNTHESIS
    localparam bit REGFILE = 1'b1;
    localparam int unsigned M = ram_macro(REGFILE, WIDTH, DEPTH);
    localparam int unsigned MW = ram_macro_width(REGFILE, MACRO_W'(M));
    localparam int unsigned MD = ram_macro_depth(REGFILE, MACRO_W'(M));
    localparam int unsigned MAW = $clog2(MD);
    localparam int unsigned WT = ram_tiles(WIDTH, MW);
    localparam int unsigned DT = ram_tiles(DEPTH, MD);
    localparam int unsigned TW = (DT > 1) ? $clog2(DT) : 1;

    logic [MAW+TW-1:0] waddr_pad;
    logic [MAW+TW-1:0] raddr_pad;
    logic [    TW-1:0] wtile;
    logic [    TW-1:0] rtile;
    logic [ WT*MW-1:0] wdata_pad;
    logic [ WT*MW-1:0] rd_tile   [DT];
    logic              rd_r;
    logic [    TW-1:0] rtile_r;
    logic [ WIDTH-1:0] hold_r;
    logic [ WIDTH-1:0] rd_word;

    assign waddr_pad = (MAW + TW)'(i_waddr);
    assign raddr_pad = (MAW + TW)'(i_raddr);
    assign wtile     = (DT > 1) ? waddr_pad[MAW+:TW] : '0;
    assign rtile     = (DT > 1) ? raddr_pad[MAW+:TW] : '0;
    assign wdata_pad = (WT * MW)'(i_wdata);

    for (genvar d = 0; d < int'(DT); d++) begin : g_d
      logic wen, ren;
      assign wen = i_we && (wtile == TW'(d));
      assign ren = i_re && (rtile == TW'(d));
      for (genvar w = 0; w < int'(WT); w++) begin : g_w
        logic [MW-1:0] wd, rd;
        assign wd = wdata_pad[w*MW+:MW];
        assign rd_tile[d][w*MW+:MW] = rd;
        case (M)
          0: begin : g_m
            fakeregfile_128x64 u_m (
                .rclk(i_clk),
                .ren_in(ren),
                .raddr_in(raddr_pad[MAW-1:0]),
                .rdata_out(rd),
                .wclk(i_clk),
                .wen_in(wen),
                .waddr_in(waddr_pad[MAW-1:0]),
                .wdata_in(wd),
                .wmask_in({MW{1'b1}})
            );
          end
          1: begin : g_m
            fakeregfile_32x46 u_m (
                .rclk(i_clk),
                .ren_in(ren),
                .raddr_in(raddr_pad[MAW-1:0]),
                .rdata_out(rd),
                .wclk(i_clk),
                .wen_in(wen),
                .waddr_in(waddr_pad[MAW-1:0]),
                .wdata_in(wd),
                .wmask_in({MW{1'b1}})
            );
          end
          default:
          begin : g_m
            fakeregfile_64x64 u_m (
                .rclk(i_clk),
                .ren_in(ren),
                .raddr_in(raddr_pad[MAW-1:0]),
                .rdata_out(rd),
                .wclk(i_clk),
                .wen_in(wen),
                .waddr_in(waddr_pad[MAW-1:0]),
                .wdata_in(wd),
                .wmask_in({MW{1'b1}})
            );
          end
        endcase
      end
    end

    // The macro output is undefined on idle cycles: keep the last word read
    always_ff @(posedge i_clk) begin
      rd_r <= i_re;
      if (i_re) rtile_r <= rtile;
      if (rd_r) hold_r <= rd_word;
    end
    assign rd_word = rd_tile[rtile_r][WIDTH-1:0];
    assign o_rdata = rd_r ? rd_word : hold_r;
`endif
  end else begin : g_flops
    logic [WIDTH-1:0] mem[DEPTH];

    always_ff @(posedge i_clk) begin
      if (i_we) mem[i_waddr] <= i_wdata;
      if (i_re) o_rdata <= mem[i_raddr];
    end
  end

  // Assertions
`ifndef SYNTHESIS
  // Checked from the second clock edge on, after the driver's synchronous reset.
  // A read of the address written in the same cycle is not allowed.
  logic sva_armed;
  initial sva_armed = 1'b0;
  always @(posedge i_clk) sva_armed <= 1'b1;

  a_no_collision :
  assert property (@(posedge i_clk) !(sva_armed && i_we && i_re && (i_raddr == i_waddr)))
  else $error("mrd_ram_1r1w: read and write of address %0d in the same cycle", i_raddr);

  if (DEPTH < 2 ** $clog2(DEPTH)) begin : g_chk_addr
    a_waddr_in_range :
    assert property (@(posedge i_clk) !(sva_armed && i_we) || (32'(i_waddr) < DEPTH))
    else $error("mrd_ram_1r1w: write address %0d out of range (DEPTH %0d)", i_waddr, DEPTH);
    a_raddr_in_range :
    assert property (@(posedge i_clk) !(sva_armed && i_re) || (32'(i_raddr) < DEPTH))
    else $error("mrd_ram_1r1w: read address %0d out of range (DEPTH %0d)", i_raddr, DEPTH);
  end
  initial begin
    a_depth :
    assert (DEPTH >= 2)
    else $fatal(1, "mrd_ram_1r1w: DEPTH must be 2 or more");
  end

  // Read returns the last write, and the read word holds until the next read
  a_read_after_write :
  assert property (@(posedge i_clk) disable iff (!sva_armed) i_we ##1 (i_re && i_raddr == $past(
      i_waddr
  ) && !(i_we && i_waddr == i_raddr)) |=> o_rdata == $past(
      i_wdata, 2
  ))
  else $error("mrd_ram_1r1w: read of address %0d missed the write before it", $past(i_raddr));

  a_read_holds :
  assert property (@(posedge i_clk) disable iff (!sva_armed) !i_re |=> $stable(o_rdata))
  else $error("mrd_ram_1r1w: read data changed without a read");
`endif

endmodule
