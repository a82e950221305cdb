  // Internal nets that tb_mrd_fest reads, from the netlist's nets (bit k of an
  // array of W-bit elements is element k / W, bit k % W)
  wire busy = {u_gates.\state_r[2] , u_gates.\state_r[1] , u_gates.\state_r[0] } != mrd_fest_pkg::FEST_IDLE;
  wire [5:0] load_v_r = {
    u_gates.\load_v_r[5] , u_gates.\load_v_r[4] , u_gates.\load_v_r[3] , u_gates.\load_v_r[2] ,
    u_gates.\load_v_r[1] , u_gates.\load_v_r[0]
  };
  wire [1:0][9:0] wr_addr = {
    u_gates.\wr_addr[19] , u_gates.\wr_addr[18] , u_gates.\wr_addr[17] , u_gates.\wr_addr[16] ,
    u_gates.\wr_addr[15] , u_gates.\wr_addr[14] , u_gates.\wr_addr[13] , u_gates.\wr_addr[12] ,
    u_gates.\wr_addr[11] , u_gates.\wr_addr[10] , u_gates.\wr_addr[9] , u_gates.\wr_addr[8] ,
    u_gates.\wr_addr[7] , u_gates.\wr_addr[6] , u_gates.\wr_addr[5] , u_gates.\wr_addr[4] ,
    u_gates.\wr_addr[3] , u_gates.\wr_addr[2] , u_gates.\wr_addr[1] , u_gates.\wr_addr[0]
  };
  wire [1:0][43:0] wr_x = {
    u_gates.\wr_x[87] , u_gates.\wr_x[86] , u_gates.\wr_x[85] , u_gates.\wr_x[84] ,
    u_gates.\wr_x[83] , u_gates.\wr_x[82] , u_gates.\wr_x[81] , u_gates.\wr_x[80] ,
    u_gates.\wr_x[79] , u_gates.\wr_x[78] , u_gates.\wr_x[77] , u_gates.\wr_x[76] ,
    u_gates.\wr_x[75] , u_gates.\wr_x[74] , u_gates.\wr_x[73] , u_gates.\wr_x[72] ,
    u_gates.\wr_x[71] , u_gates.\wr_x[70] , u_gates.\wr_x[69] , u_gates.\wr_x[68] ,
    u_gates.\wr_x[67] , u_gates.\wr_x[66] , u_gates.\wr_x[65] , u_gates.\wr_x[64] ,
    u_gates.\wr_x[63] , u_gates.\wr_x[62] , u_gates.\wr_x[61] , u_gates.\wr_x[60] ,
    u_gates.\wr_x[59] , u_gates.\wr_x[58] , u_gates.\wr_x[57] , u_gates.\wr_x[56] ,
    u_gates.\wr_x[55] , u_gates.\wr_x[54] , u_gates.\wr_x[53] , u_gates.\wr_x[52] ,
    u_gates.\wr_x[51] , u_gates.\wr_x[50] , u_gates.\wr_x[49] , u_gates.\wr_x[48] ,
    u_gates.\wr_x[47] , u_gates.\wr_x[46] , u_gates.\wr_x[45] , u_gates.\wr_x[44] ,
    u_gates.\wr_x[43] , u_gates.\wr_x[42] , u_gates.\wr_x[41] , u_gates.\wr_x[40] ,
    u_gates.\wr_x[39] , u_gates.\wr_x[38] , u_gates.\wr_x[37] , u_gates.\wr_x[36] ,
    u_gates.\wr_x[35] , u_gates.\wr_x[34] , u_gates.\wr_x[33] , u_gates.\wr_x[32] ,
    u_gates.\wr_x[31] , u_gates.\wr_x[30] , u_gates.\wr_x[29] , u_gates.\wr_x[28] ,
    u_gates.\wr_x[27] , u_gates.\wr_x[26] , u_gates.\wr_x[25] , u_gates.\wr_x[24] ,
    u_gates.\wr_x[23] , u_gates.\wr_x[22] , u_gates.\wr_x[21] , u_gates.\wr_x[20] ,
    u_gates.\wr_x[19] , u_gates.\wr_x[18] , u_gates.\wr_x[17] , u_gates.\wr_x[16] ,
    u_gates.\wr_x[15] , u_gates.\wr_x[14] , u_gates.\wr_x[13] , u_gates.\wr_x[12] ,
    u_gates.\wr_x[11] , u_gates.\wr_x[10] , u_gates.\wr_x[9] , u_gates.\wr_x[8] ,
    u_gates.\wr_x[7] , u_gates.\wr_x[6] , u_gates.\wr_x[5] , u_gates.\wr_x[4] ,
    u_gates.\wr_x[3] , u_gates.\wr_x[2] , u_gates.\wr_x[1] , u_gates.\wr_x[0]
  };
  wire [1:0][43:0] wr_y = {
    u_gates.\wr_y[87] , u_gates.\wr_y[86] , u_gates.\wr_y[85] , u_gates.\wr_y[84] ,
    u_gates.\wr_y[83] , u_gates.\wr_y[82] , u_gates.\wr_y[81] , u_gates.\wr_y[80] ,
    u_gates.\wr_y[79] , u_gates.\wr_y[78] , u_gates.\wr_y[77] , u_gates.\wr_y[76] ,
    u_gates.\wr_y[75] , u_gates.\wr_y[74] , u_gates.\wr_y[73] , u_gates.\wr_y[72] ,
    u_gates.\wr_y[71] , u_gates.\wr_y[70] , u_gates.\wr_y[69] , u_gates.\wr_y[68] ,
    u_gates.\wr_y[67] , u_gates.\wr_y[66] , u_gates.\wr_y[65] , u_gates.\wr_y[64] ,
    u_gates.\wr_y[63] , u_gates.\wr_y[62] , u_gates.\wr_y[61] , u_gates.\wr_y[60] ,
    u_gates.\wr_y[59] , u_gates.\wr_y[58] , u_gates.\wr_y[57] , u_gates.\wr_y[56] ,
    u_gates.\wr_y[55] , u_gates.\wr_y[54] , u_gates.\wr_y[53] , u_gates.\wr_y[52] ,
    u_gates.\wr_y[51] , u_gates.\wr_y[50] , u_gates.\wr_y[49] , u_gates.\wr_y[48] ,
    u_gates.\wr_y[47] , u_gates.\wr_y[46] , u_gates.\wr_y[45] , u_gates.\wr_y[44] ,
    u_gates.\wr_y[43] , u_gates.\wr_y[42] , u_gates.\wr_y[41] , u_gates.\wr_y[40] ,
    u_gates.\wr_y[39] , u_gates.\wr_y[38] , u_gates.\wr_y[37] , u_gates.\wr_y[36] ,
    u_gates.\wr_y[35] , u_gates.\wr_y[34] , u_gates.\wr_y[33] , u_gates.\wr_y[32] ,
    u_gates.\wr_y[31] , u_gates.\wr_y[30] , u_gates.\wr_y[29] , u_gates.\wr_y[28] ,
    u_gates.\wr_y[27] , u_gates.\wr_y[26] , u_gates.\wr_y[25] , u_gates.\wr_y[24] ,
    u_gates.\wr_y[23] , u_gates.\wr_y[22] , u_gates.\wr_y[21] , u_gates.\wr_y[20] ,
    u_gates.\wr_y[19] , u_gates.\wr_y[18] , u_gates.\wr_y[17] , u_gates.\wr_y[16] ,
    u_gates.\wr_y[15] , u_gates.\wr_y[14] , u_gates.\wr_y[13] , u_gates.\wr_y[12] ,
    u_gates.\wr_y[11] , u_gates.\wr_y[10] , u_gates.\wr_y[9] , u_gates.\wr_y[8] ,
    u_gates.\wr_y[7] , u_gates.\wr_y[6] , u_gates.\wr_y[5] , u_gates.\wr_y[4] ,
    u_gates.\wr_y[3] , u_gates.\wr_y[2] , u_gates.\wr_y[1] , u_gates.\wr_y[0]
  };
  wire [4:0] bfly_last_r = {
    u_gates.\bfly_last_r[4] , u_gates.\bfly_last_r[3] , u_gates.\bfly_last_r[2] , u_gates.\bfly_last_r[1] ,
    u_gates.\bfly_last_r[0]
  };
  wire [4:0][9:0] bfly_top_r = {
    u_gates.\bfly_top_r[0][49] , u_gates.\bfly_top_r[0][48] , u_gates.\bfly_top_r[0][47] , u_gates.\bfly_top_r[0][46] ,
    u_gates.\bfly_top_r[0][45] , u_gates.\bfly_top_r[0][44] , u_gates.\bfly_top_r[0][43] , u_gates.\bfly_top_r[0][42] ,
    u_gates.\bfly_top_r[0][41] , u_gates.\bfly_top_r[0][40] , u_gates.\bfly_top_r[0][39] , u_gates.\bfly_top_r[0][38] ,
    u_gates.\bfly_top_r[0][37] , u_gates.\bfly_top_r[0][36] , u_gates.\bfly_top_r[0][35] , u_gates.\bfly_top_r[0][34] ,
    u_gates.\bfly_top_r[0][33] , u_gates.\bfly_top_r[0][32] , u_gates.\bfly_top_r[0][31] , u_gates.\bfly_top_r[0][30] ,
    u_gates.\bfly_top_r[0][29] , u_gates.\bfly_top_r[0][28] , u_gates.\bfly_top_r[0][27] , u_gates.\bfly_top_r[0][26] ,
    u_gates.\bfly_top_r[0][25] , u_gates.\bfly_top_r[0][24] , u_gates.\bfly_top_r[0][23] , u_gates.\bfly_top_r[0][22] ,
    u_gates.\bfly_top_r[0][21] , u_gates.\bfly_top_r[0][20] , u_gates.\bfly_top_r[0][19] , u_gates.\bfly_top_r[0][18] ,
    u_gates.\bfly_top_r[0][17] , u_gates.\bfly_top_r[0][16] , u_gates.\bfly_top_r[0][15] , u_gates.\bfly_top_r[0][14] ,
    u_gates.\bfly_top_r[0][13] , u_gates.\bfly_top_r[0][12] , u_gates.\bfly_top_r[0][11] , u_gates.\bfly_top_r[0][10] ,
    u_gates.\bfly_top_r[0][9] , u_gates.\bfly_top_r[0][8] , u_gates.\bfly_top_r[0][7] , u_gates.\bfly_top_r[0][6] ,
    u_gates.\bfly_top_r[0][5] , u_gates.\bfly_top_r[0][4] , u_gates.\bfly_top_r[0][3] , u_gates.\bfly_top_r[0][2] ,
    u_gates.\bfly_top_r[0][1] , u_gates.\bfly_top_r[0][0]
  };
  wire [4:0][9:0] bfly_bot_r = {
    u_gates.\bfly_bot_r[0][49] , u_gates.\bfly_bot_r[0][48] , u_gates.\bfly_bot_r[0][47] , u_gates.\bfly_bot_r[0][46] ,
    u_gates.\bfly_bot_r[0][45] , u_gates.\bfly_bot_r[0][44] , u_gates.\bfly_bot_r[0][43] , u_gates.\bfly_bot_r[0][42] ,
    u_gates.\bfly_bot_r[0][41] , u_gates.\bfly_bot_r[0][40] , u_gates.\bfly_bot_r[0][39] , u_gates.\bfly_bot_r[0][38] ,
    u_gates.\bfly_bot_r[0][37] , u_gates.\bfly_bot_r[0][36] , u_gates.\bfly_bot_r[0][35] , u_gates.\bfly_bot_r[0][34] ,
    u_gates.\bfly_bot_r[0][33] , u_gates.\bfly_bot_r[0][32] , u_gates.\bfly_bot_r[0][31] , u_gates.\bfly_bot_r[0][30] ,
    u_gates.\bfly_bot_r[0][29] , u_gates.\bfly_bot_r[0][28] , u_gates.\bfly_bot_r[0][27] , u_gates.\bfly_bot_r[0][26] ,
    u_gates.\bfly_bot_r[0][25] , u_gates.\bfly_bot_r[0][24] , u_gates.\bfly_bot_r[0][23] , u_gates.\bfly_bot_r[0][22] ,
    u_gates.\bfly_bot_r[0][21] , u_gates.\bfly_bot_r[0][20] , u_gates.\bfly_bot_r[0][19] , u_gates.\bfly_bot_r[0][18] ,
    u_gates.\bfly_bot_r[0][17] , u_gates.\bfly_bot_r[0][16] , u_gates.\bfly_bot_r[0][15] , u_gates.\bfly_bot_r[0][14] ,
    u_gates.\bfly_bot_r[0][13] , u_gates.\bfly_bot_r[0][12] , u_gates.\bfly_bot_r[0][11] , u_gates.\bfly_bot_r[0][10] ,
    u_gates.\bfly_bot_r[0][9] , u_gates.\bfly_bot_r[0][8] , u_gates.\bfly_bot_r[0][7] , u_gates.\bfly_bot_r[0][6] ,
    u_gates.\bfly_bot_r[0][5] , u_gates.\bfly_bot_r[0][4] , u_gates.\bfly_bot_r[0][3] , u_gates.\bfly_bot_r[0][2] ,
    u_gates.\bfly_bot_r[0][1] , u_gates.\bfly_bot_r[0][0]
  };
  wire [43:0] bfly_x_top = {
    u_gates.\bfly_x_top[43] , u_gates.\bfly_x_top[42] , u_gates.\bfly_x_top[41] , u_gates.\bfly_x_top[40] ,
    u_gates.\bfly_x_top[39] , u_gates.\bfly_x_top[38] , u_gates.\bfly_x_top[37] , u_gates.\bfly_x_top[36] ,
    u_gates.\bfly_x_top[35] , u_gates.\bfly_x_top[34] , u_gates.\bfly_x_top[33] , u_gates.\bfly_x_top[32] ,
    u_gates.\bfly_x_top[31] , u_gates.\bfly_x_top[30] , u_gates.\bfly_x_top[29] , u_gates.\bfly_x_top[28] ,
    u_gates.\bfly_x_top[27] , u_gates.\bfly_x_top[26] , u_gates.\bfly_x_top[25] , u_gates.\bfly_x_top[24] ,
    u_gates.\bfly_x_top[23] , u_gates.\bfly_x_top[22] , u_gates.\bfly_x_top[21] , u_gates.\bfly_x_top[20] ,
    u_gates.\bfly_x_top[19] , u_gates.\bfly_x_top[18] , u_gates.\bfly_x_top[17] , u_gates.\bfly_x_top[16] ,
    u_gates.\bfly_x_top[15] , u_gates.\bfly_x_top[14] , u_gates.\bfly_x_top[13] , u_gates.\bfly_x_top[12] ,
    u_gates.\bfly_x_top[11] , u_gates.\bfly_x_top[10] , u_gates.\bfly_x_top[9] , u_gates.\bfly_x_top[8] ,
    u_gates.\bfly_x_top[7] , u_gates.\bfly_x_top[6] , u_gates.\bfly_x_top[5] , u_gates.\bfly_x_top[4] ,
    u_gates.\bfly_x_top[3] , u_gates.\bfly_x_top[2] , u_gates.\bfly_x_top[1] , u_gates.\bfly_x_top[0]
  };
  wire [43:0] bfly_y_top = {
    u_gates.\bfly_y_top[43] , u_gates.\bfly_y_top[42] , u_gates.\bfly_y_top[41] , u_gates.\bfly_y_top[40] ,
    u_gates.\bfly_y_top[39] , u_gates.\bfly_y_top[38] , u_gates.\bfly_y_top[37] , u_gates.\bfly_y_top[36] ,
    u_gates.\bfly_y_top[35] , u_gates.\bfly_y_top[34] , u_gates.\bfly_y_top[33] , u_gates.\bfly_y_top[32] ,
    u_gates.\bfly_y_top[31] , u_gates.\bfly_y_top[30] , u_gates.\bfly_y_top[29] , u_gates.\bfly_y_top[28] ,
    u_gates.\bfly_y_top[27] , u_gates.\bfly_y_top[26] , u_gates.\bfly_y_top[25] , u_gates.\bfly_y_top[24] ,
    u_gates.\bfly_y_top[23] , u_gates.\bfly_y_top[22] , u_gates.\bfly_y_top[21] , u_gates.\bfly_y_top[20] ,
    u_gates.\bfly_y_top[19] , u_gates.\bfly_y_top[18] , u_gates.\bfly_y_top[17] , u_gates.\bfly_y_top[16] ,
    u_gates.\bfly_y_top[15] , u_gates.\bfly_y_top[14] , u_gates.\bfly_y_top[13] , u_gates.\bfly_y_top[12] ,
    u_gates.\bfly_y_top[11] , u_gates.\bfly_y_top[10] , u_gates.\bfly_y_top[9] , u_gates.\bfly_y_top[8] ,
    u_gates.\bfly_y_top[7] , u_gates.\bfly_y_top[6] , u_gates.\bfly_y_top[5] , u_gates.\bfly_y_top[4] ,
    u_gates.\bfly_y_top[3] , u_gates.\bfly_y_top[2] , u_gates.\bfly_y_top[1] , u_gates.\bfly_y_top[0]
  };
  wire [43:0] bfly_x_bot = {
    u_gates.\bfly_x_bot[43] , u_gates.\bfly_x_bot[42] , u_gates.\bfly_x_bot[41] , u_gates.\bfly_x_bot[40] ,
    u_gates.\bfly_x_bot[39] , u_gates.\bfly_x_bot[38] , u_gates.\bfly_x_bot[37] , u_gates.\bfly_x_bot[36] ,
    u_gates.\bfly_x_bot[35] , u_gates.\bfly_x_bot[34] , u_gates.\bfly_x_bot[33] , u_gates.\bfly_x_bot[32] ,
    u_gates.\bfly_x_bot[31] , u_gates.\bfly_x_bot[30] , u_gates.\bfly_x_bot[29] , u_gates.\bfly_x_bot[28] ,
    u_gates.\bfly_x_bot[27] , u_gates.\bfly_x_bot[26] , u_gates.\bfly_x_bot[25] , u_gates.\bfly_x_bot[24] ,
    u_gates.\bfly_x_bot[23] , u_gates.\bfly_x_bot[22] , u_gates.\bfly_x_bot[21] , u_gates.\bfly_x_bot[20] ,
    u_gates.\bfly_x_bot[19] , u_gates.\bfly_x_bot[18] , u_gates.\bfly_x_bot[17] , u_gates.\bfly_x_bot[16] ,
    u_gates.\bfly_x_bot[15] , u_gates.\bfly_x_bot[14] , u_gates.\bfly_x_bot[13] , u_gates.\bfly_x_bot[12] ,
    u_gates.\bfly_x_bot[11] , u_gates.\bfly_x_bot[10] , u_gates.\bfly_x_bot[9] , u_gates.\bfly_x_bot[8] ,
    u_gates.\bfly_x_bot[7] , u_gates.\bfly_x_bot[6] , u_gates.\bfly_x_bot[5] , u_gates.\bfly_x_bot[4] ,
    u_gates.\bfly_x_bot[3] , u_gates.\bfly_x_bot[2] , u_gates.\bfly_x_bot[1] , u_gates.\bfly_x_bot[0]
  };
  wire [43:0] bfly_y_bot = {
    u_gates.\bfly_y_bot[43] , u_gates.\bfly_y_bot[42] , u_gates.\bfly_y_bot[41] , u_gates.\bfly_y_bot[40] ,
    u_gates.\bfly_y_bot[39] , u_gates.\bfly_y_bot[38] , u_gates.\bfly_y_bot[37] , u_gates.\bfly_y_bot[36] ,
    u_gates.\bfly_y_bot[35] , u_gates.\bfly_y_bot[34] , u_gates.\bfly_y_bot[33] , u_gates.\bfly_y_bot[32] ,
    u_gates.\bfly_y_bot[31] , u_gates.\bfly_y_bot[30] , u_gates.\bfly_y_bot[29] , u_gates.\bfly_y_bot[28] ,
    u_gates.\bfly_y_bot[27] , u_gates.\bfly_y_bot[26] , u_gates.\bfly_y_bot[25] , u_gates.\bfly_y_bot[24] ,
    u_gates.\bfly_y_bot[23] , u_gates.\bfly_y_bot[22] , u_gates.\bfly_y_bot[21] , u_gates.\bfly_y_bot[20] ,
    u_gates.\bfly_y_bot[19] , u_gates.\bfly_y_bot[18] , u_gates.\bfly_y_bot[17] , u_gates.\bfly_y_bot[16] ,
    u_gates.\bfly_y_bot[15] , u_gates.\bfly_y_bot[14] , u_gates.\bfly_y_bot[13] , u_gates.\bfly_y_bot[12] ,
    u_gates.\bfly_y_bot[11] , u_gates.\bfly_y_bot[10] , u_gates.\bfly_y_bot[9] , u_gates.\bfly_y_bot[8] ,
    u_gates.\bfly_y_bot[7] , u_gates.\bfly_y_bot[6] , u_gates.\bfly_y_bot[5] , u_gates.\bfly_y_bot[4] ,
    u_gates.\bfly_y_bot[3] , u_gates.\bfly_y_bot[2] , u_gates.\bfly_y_bot[1] , u_gates.\bfly_y_bot[0]
  };
  wire [9:0] peak_bin = {
    u_gates.\peak_bin[9] , u_gates.\peak_bin[8] , u_gates.\peak_bin[7] , u_gates.\peak_bin[6] ,
    u_gates.\peak_bin[5] , u_gates.\peak_bin[4] , u_gates.\peak_bin[3] , u_gates.\peak_bin[2] ,
    u_gates.\peak_bin[1] , u_gates.\peak_bin[0]
  };
