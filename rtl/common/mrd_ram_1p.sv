// Single-port RAM wrapper with one cycle of read latency
module mrd_ram_1p
  import mrd_ram_pkg::*;
#(
    parameter int unsigned WIDTH = 32,
    parameter int unsigned DEPTH = 64
) (
    input  logic                     i_clk,
    input  logic                     i_en,
    input  logic                     i_we,
    input  logic [$clog2(DEPTH)-1:0] i_addr,
    input  logic [        WIDTH-1:0] i_wdata,
    output logic [        WIDTH-1:0] o_rdata
);

  localparam bit USE_MACRO = ram_use_macro(WIDTH, DEPTH);

  // Under SYNTHESIS an array over RAM_FLOP_BITS is tiled with the ASAP7
  // fakeram macro that ram_macro() picks, and anything smaller stays flops.
  // The macro modules are not in the repository, so lint and elab never
  // compile this branch and the flow reads them from ADDITIONAL_LIBS.
  if (USE_MACRO) begin : g_macro
`ifdef SYNTHESIS
    localparam bit REGFILE = 1'b0;
    localparam int unsigned M = ram_macro(REGFILE, WIDTH, DEPTH);
    localparam int unsigned MW = ram_macro_width(REGFILE, MACRO_W'(M));
    localparam int unsigned MD = ram_macro_depth(REGFILE, MACRO_W'(M));
    localparam int unsigned MAW = $clog2(MD);
    localparam int unsigned WT = ram_tiles(WIDTH, MW);
    localparam int unsigned DT = ram_tiles(DEPTH, MD);
    localparam int unsigned TW = (DT > 1) ? $clog2(DT) : 1;

    logic [MAW+TW-1:0] addr_pad;
    logic [    TW-1:0] tile;
    logic [ WT*MW-1:0] wdata_pad;
    logic [ WT*MW-1:0] rd_tile   [DT];
    logic              rd_r;
    logic [    TW-1:0] tile_r;
    logic [ WIDTH-1:0] hold_r;
    logic [ WIDTH-1:0] rd_word;

    assign addr_pad  = (MAW + TW)'(i_addr);
    assign tile      = (DT > 1) ? addr_pad[MAW+:TW] : '0;
    assign wdata_pad = (WT * MW)'(i_wdata);

    for (genvar d = 0; d < int'(DT); d++) begin : g_d
      logic ce;
      assign ce = i_en && (tile == TW'(d));
      for (genvar w = 0; w < int'(WT); w++) begin : g_w
        logic [MW-1:0] wd, rd;
        assign wd = wdata_pad[w*MW+:MW];
        assign rd_tile[d][w*MW+:MW] = rd;
        case (M)
          0: begin : g_m
            fakeram7_128x64 u_m (
                .clk(i_clk),
                .ce_in(ce),
                .we_in(i_we),
                .addr_in(addr_pad[MAW-1:0]),
                .wd_in(wd),
                .rd_out(rd)
            );
          end
          1: begin : g_m
            fakeram7_2048x39 u_m (
                .clk(i_clk),
                .ce_in(ce),
                .we_in(i_we),
                .addr_in(addr_pad[MAW-1:0]),
                .wd_in(wd),
                .rd_out(rd)
            );
          end
          2: begin : g_m
            fakeram7_256x256 u_m (
                .clk(i_clk),
                .ce_in(ce),
                .we_in(i_we),
                .addr_in(addr_pad[MAW-1:0]),
                .wd_in(wd),
                .rd_out(rd)
            );
          end
          3: begin : g_m
            fakeram7_256x32 u_m (
                .clk(i_clk),
                .ce_in(ce),
                .we_in(i_we),
                .addr_in(addr_pad[MAW-1:0]),
                .wd_in(wd),
                .rd_out(rd)
            );
          end
          4: begin : g_m
            fakeram7_256x34 u_m (
                .clk(i_clk),
                .ce_in(ce),
                .we_in(i_we),
                .addr_in(addr_pad[MAW-1:0]),
                .wd_in(wd),
                .rd_out(rd)
            );
          end
          5: begin : g_m
            fakeram7_64x21 u_m (
                .clk(i_clk),
                .ce_in(ce),
                .we_in(i_we),
                .addr_in(addr_pad[MAW-1:0]),
                .wd_in(wd),
                .rd_out(rd)
            );
          end
          6: begin : g_m
            fakeram7_64x25 u_m (
                .clk(i_clk),
                .ce_in(ce),
                .we_in(i_we),
                .addr_in(addr_pad[MAW-1:0]),
                .wd_in(wd),
                .rd_out(rd)
            );
          end
          7: begin : g_m
            fakeram7_64x256 u_m (
                .clk(i_clk),
                .ce_in(ce),
                .we_in(i_we),
                .addr_in(addr_pad[MAW-1:0]),
                .wd_in(wd),
                .rd_out(rd)
            );
          end
          8: begin : g_m
            fakeram7_64x28 u_m (
                .clk(i_clk),
                .ce_in(ce),
                .we_in(i_we),
                .addr_in(addr_pad[MAW-1:0]),
                .wd_in(wd),
                .rd_out(rd)
            );
          end
          9: begin : g_m
            fakeram_256x128 u_m (
                .clk(i_clk),
                .ce_in(ce),
                .we_in(i_we),
                .addr_in(addr_pad[MAW-1:0]),
                .wd_in(wd),
                .rd_out(rd)
            );
          end
          10: begin : g_m
            fakeram_256x64 u_m (
                .clk(i_clk),
                .ce_in(ce),
                .we_in(i_we),
                .addr_in(addr_pad[MAW-1:0]),
                .wd_in(wd),
                .rd_out(rd)
            );
          end
          11: begin : g_m
            fakeram_32x46 u_m (
                .clk(i_clk),
                .ce_in(ce),
                .we_in(i_we),
                .addr_in(addr_pad[MAW-1:0]),
                .wd_in(wd),
                .rd_out(rd)
            );
          end
          12: begin : g_m
            fakeram_512x8 u_m (
                .clk(i_clk),
                .ce_in(ce),
                .we_in(i_we),
                .addr_in(addr_pad[MAW-1:0]),
                .wd_in(wd),
                .rd_out(rd)
            );
          end
          13: begin : g_m
            fakeram_64x20 u_m (
                .clk(i_clk),
                .ce_in(ce),
                .we_in(i_we),
                .addr_in(addr_pad[MAW-1:0]),
                .wd_in(wd),
                .rd_out(rd)
            );
          end
          default:
          begin : g_m
            fakeram_64x22 u_m (
                .clk(i_clk),
                .ce_in(ce),
                .we_in(i_we),
                .addr_in(addr_pad[MAW-1:0]),
                .wd_in(wd),
                .rd_out(rd)
            );
          end
        endcase
      end
    end

    // The macro output changes on writes and idle cycles: keep the last word read
    always_ff @(posedge i_clk) begin
      rd_r <= i_en && !i_we;
      if (i_en && !i_we) tile_r <= tile;
      if (rd_r) hold_r <= rd_word;
    end
    assign rd_word = rd_tile[tile_r][WIDTH-1:0];
    assign o_rdata = rd_r ? rd_word : hold_r;
`endif
  end else begin : g_flops
    logic [WIDTH-1:0] mem[DEPTH];

    always_ff @(posedge i_clk) begin
      if (i_en) begin
        if (i_we) mem[i_addr] <= i_wdata;
        else o_rdata <= mem[i_addr];
      end
    end
  end

  // Assertions
`ifndef SYNTHESIS
  if (DEPTH < 2 ** $clog2(DEPTH)) begin : g_chk_addr
    // Checked from the second clock edge on, after the driver's synchronous reset
    logic sva_armed;
    initial sva_armed = 1'b0;
    always @(posedge i_clk) sva_armed <= 1'b1;

    a_addr_in_range :
    assert property (@(posedge i_clk) !(sva_armed && i_en) || (32'(i_addr) < DEPTH))
    else $error("mrd_ram_1p: address %0d out of range (DEPTH %0d)", i_addr, DEPTH);
  end
  initial begin
    a_depth :
    assert (DEPTH >= 2)
    else $fatal(1, "mrd_ram_1p: DEPTH must be 2 or more");
  end

  // Read returns the last write, and the read word holds until the next read
  logic sva_live;
  initial sva_live = 1'b0;
  always @(posedge i_clk) sva_live <= 1'b1;

  a_read_after_write :
  assert property (@(posedge i_clk) disable iff (!sva_live)
      (i_en && i_we) ##1 (i_en && !i_we && i_addr == $past(
      i_addr
  )) |=> o_rdata == $past(
      i_wdata, 2
  ))
  else $error("mrd_ram_1p: read of address %0d missed the write before it", $past(i_addr));

  a_read_holds :
  assert property (@(posedge i_clk) disable iff (!sva_live) !(i_en && !i_we) |=> $stable(o_rdata))
  else $error("mrd_ram_1p: read data changed without a read");
`endif

endmodule
