  // Internal nets that tb_mrd_fest reads, by their flat names in the read
  wire busy = u_gates.state_r != mrd_fest_pkg::FEST_IDLE;
  wire [5:0] load_v_r = u_gates.load_v_r;
  wire [1:0][9:0] wr_addr = u_gates.wr_addr;
  wire [1:0][43:0] wr_x = u_gates.wr_x;
  wire [1:0][43:0] wr_y = u_gates.wr_y;
  wire [4:0] bfly_last_r = u_gates.bfly_last_r;
  wire [43:0] bfly_x_top = u_gates.bfly_x_top;
  wire [43:0] bfly_y_top = u_gates.bfly_y_top;
  wire [43:0] bfly_x_bot = u_gates.bfly_x_bot;
  wire [43:0] bfly_y_bot = u_gates.bfly_y_bot;
  wire [9:0] peak_bin = u_gates.peak_bin;

  // Yosys declares the address arrays [4:0] where the RTL has [5], so we
  // copy them by index. A whole-array assignment would reverse the order.
  wire [9:0] bfly_top_r[5];
  wire [9:0] bfly_bot_r[5];
  for (genvar k = 0; k < 5; k++) begin : g_bfly
    assign bfly_top_r[k] = u_gates.bfly_top_r[k];
    assign bfly_bot_r[k] = u_gates.bfly_bot_r[k];
  end
