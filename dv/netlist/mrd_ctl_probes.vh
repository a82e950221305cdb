  // Internal signals that tb_mrd_ctl reads, from the netlist's nets
  wire [3:0] seq_state = {
    u_gates.\seq_state[3] , u_gates.\seq_state[2] , u_gates.\seq_state[1] , u_gates.\seq_state[0]
  };
  wire loss = u_gates.loss;

  if (1) begin : u_seq
    wire [3:0] state_r = u_gates.u_seq.o_state;
    // The netlist has no next-state net, so +SEQ_TRACE prints only on a loss
    wire [3:0] state_nxt = state_r;
  end

  if (1) begin : u_mon
    wire [15:0] lol_r = {
      u_gates.u_mon.\lol_r[15] , u_gates.u_mon.\lol_r[14] , u_gates.u_mon.\lol_r[13] ,
      u_gates.u_mon.\lol_r[12] , u_gates.u_mon.\lol_r[11] , u_gates.u_mon.\lol_r[10] ,
      u_gates.u_mon.\lol_r[9] , u_gates.u_mon.\lol_r[8] , u_gates.u_mon.\lol_r[7] ,
      u_gates.u_mon.\lol_r[6] , u_gates.u_mon.\lol_r[5] , u_gates.u_mon.\lol_r[4] ,
      u_gates.u_mon.\lol_r[3] , u_gates.u_mon.\lol_r[2] , u_gates.u_mon.\lol_r[1] ,
      u_gates.u_mon.\lol_r[0]
    };
  end
