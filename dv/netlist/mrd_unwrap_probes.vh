  // Internal nets that tb_mrd_unwrap reads, from the netlist's nets (one
  // block per word at PARALLEL 16)
  if (1) begin : u_chain_x
    wire signed [0:0][1:0] step_r = {u_gates.u_chain_x.\step_r[1] , u_gates.u_chain_x.\step_r[0] };
  end

  if (1) begin : u_chain_y
    wire signed [0:0][1:0] step_r = {u_gates.u_chain_y.\step_r[1] , u_gates.u_chain_y.\step_r[0] };
  end

  if (1) begin : u_rotate_x
    wire [0:0][1:0] quad_e5_r = {u_gates.u_rotate_x.\quad_e5_r[1] , u_gates.u_rotate_x.\quad_e5_r[0] };
  end

  if (1) begin : u_rotate_y
    wire [0:0][1:0] quad_e5_r = {u_gates.u_rotate_y.\quad_e5_r[1] , u_gates.u_rotate_y.\quad_e5_r[0] };
  end
