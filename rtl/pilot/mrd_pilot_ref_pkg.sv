// Reference slicer and Gray mapping of the pilot checks, for simulation and formal
`ifndef SYNTHESIS
package mrd_pilot_ref_pkg;

  // Axis levels in units of the inner level, -3, -1, +1 or +3
  typedef logic signed [2:0] ref_level_t;

  typedef struct packed {
    ref_level_t re;
    ref_level_t im;
  } ref_point_t;

  // Slicer
  function automatic ref_level_t ref_axis(logic signed [mrd_pkg::CR_W-1:0] value, logic qam);
    if (!qam) return (value < 0) ? -3'sd1 : 3'sd1;
    if (value >= 128) return 3'sd3;
    if (value >= 0) return 3'sd1;
    if (value >= -128) return -3'sd1;
    return -3'sd3;
  endfunction

  // Multiply by exp(-j c pi/2) and Gray-code
  function automatic logic [3:0] ref_nibble(ref_point_t point, logic [1:0] corr, logic qam);
    ref_point_t turned;
    turned = point;
    for (int i = 0; i < 4; i++) begin
      if (2'(i) < corr) turned = '{re: turned.im, im: -turned.re};
    end
    if (!qam) return {2'b00, turned.re < 0, turned.im < 0};
    return {
      turned.re < 0,
      turned.re == 1 || turned.re == -1,
      turned.im < 0,
      turned.im == 1 || turned.im == -1
    };
  endfunction

endpackage
`endif
