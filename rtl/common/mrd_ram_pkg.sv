// RAM macro choice shared by mrd_ram_1p and mrd_ram_1r1w
package mrd_ram_pkg;

  // Arrays of this many bits or less stay flops
  localparam int unsigned RAM_FLOP_BITS = 4096;

  // ASAP7 fake macros as {depth, width}, in the case order of the wrappers.
  // Single-port fakeram for mrd_ram_1p, fakeregfile for mrd_ram_1r1w.
  localparam int unsigned SRAM_MACROS = 15;
  localparam int unsigned SRAM_DEPTH[SRAM_MACROS] = '{
      128,
      2048,
      256,
      256,
      256,
      64,
      64,
      64,
      64,
      256,
      256,
      32,
      512,
      64,
      64
  };
  localparam int unsigned SRAM_WIDTH[SRAM_MACROS] = '{
      64,
      39,
      256,
      32,
      34,
      21,
      25,
      256,
      28,
      128,
      64,
      46,
      8,
      20,
      22
  };

  localparam int unsigned REGFILE_MACROS = 3;
  localparam int unsigned REGFILE_DEPTH[REGFILE_MACROS] = '{128, 32, 64};
  localparam int unsigned REGFILE_WIDTH[REGFILE_MACROS] = '{64, 46, 64};

  // Macros only under SYNTHESIS, so simulation, lint and elab keep the flop array
`ifdef SYNTHESIS
  localparam bit RAM_MACROS_ON = 1'b1;
`else
  localparam bit RAM_MACROS_ON = 1'b0;
`endif

  localparam int unsigned MACRO_W = $clog2(SRAM_MACROS);
  localparam int unsigned REGFILE_W = $clog2(REGFILE_MACROS);

  function automatic bit ram_use_macro(int unsigned width, int unsigned depth);
    return RAM_MACROS_ON && width * depth > RAM_FLOP_BITS;
  endfunction

  function automatic int unsigned ram_macro_depth(bit regfile, logic [MACRO_W-1:0] macro);
    if (regfile) return REGFILE_DEPTH[macro[REGFILE_W-1:0]];
    return SRAM_DEPTH[macro];
  endfunction

  function automatic int unsigned ram_macro_width(bit regfile, logic [MACRO_W-1:0] macro);
    if (regfile) return REGFILE_WIDTH[macro[REGFILE_W-1:0]];
    return SRAM_WIDTH[macro];
  endfunction

  function automatic int unsigned ram_tiles(int unsigned size, int unsigned step);
    return (size + step - 1) / step;
  endfunction

  // Macro with the least tiles x (macro bits + RAM_FLOP_BITS), the second term
  // standing for the overhead of each tile
  function automatic logic [MACRO_W-1:0] ram_macro(bit regfile, int unsigned width,
                                                   int unsigned depth);
    logic [MACRO_W-1:0] best = '0;
    int unsigned best_cost = '1;
    int unsigned count = regfile ? REGFILE_MACROS : SRAM_MACROS;
    for (int unsigned m = 0; m < count; m++) begin
      int unsigned macro_width = ram_macro_width(regfile, MACRO_W'(m));
      int unsigned macro_depth = ram_macro_depth(regfile, MACRO_W'(m));
      int unsigned tiles = ram_tiles(width, macro_width) * ram_tiles(depth, macro_depth);
      int unsigned cost = tiles * (macro_width * macro_depth + RAM_FLOP_BITS);
      if (cost < best_cost) begin
        best_cost = cost;
        best = MACRO_W'(m);
      end
    end
    return best;
  endfunction

endpackage
