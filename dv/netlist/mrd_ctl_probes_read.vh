  // Internal signals that tb_mrd_ctl reads, by their flat names in the read
  wire [3:0] seq_state = u_gates.seq_state;
  wire loss = u_gates.loss;

  if (1) begin : u_seq
    wire [3:0] state_r = u_gates.\u_seq.state_r ;
    wire [3:0] state_nxt = u_gates.\u_seq.state_nxt ;
  end

  if (1) begin : u_mon
    wire [15:0] lol_r = u_gates.\u_mon.lol_r ;
  end
