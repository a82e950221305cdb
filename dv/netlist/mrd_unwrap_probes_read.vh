  // Internal nets that tb_mrd_unwrap reads, by their flat names in the read
  localparam int unsigned BPW = mrd_pkg::blocks_per_word(PARALLEL);

  if (1) begin : u_chain_x
    wire signed [BPW-1:0][1:0] step_r = u_gates.\u_chain_x.step_r ;
  end

  if (1) begin : u_chain_y
    wire signed [BPW-1:0][1:0] step_r = u_gates.\u_chain_y.step_r ;
  end

  if (1) begin : u_rotate_x
    wire [BPW-1:0][1:0] quad_e5_r = u_gates.\u_rotate_x.quad_e5_r ;
  end

  if (1) begin : u_rotate_y
    wire [BPW-1:0][1:0] quad_e5_r = u_gates.\u_rotate_y.quad_e5_r ;
  end
