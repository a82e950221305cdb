// Watchdog and stimulus helpers of the carrier-recovery testbenches
package mrd_cr_tb_pkg;
  import mrd_cr_model_pkg::*;

  // Ends the test as failed once the clock has run past limit cycles. The
  // limit is passed by reference because a testbench may set it after time 0.
  task automatic watchdog(ref logic clk, ref int limit);
    int cycles = 0;
    forever begin
      @(posedge clk);
      if (cycles > limit) begin
        $display("TEST FAILED: watchdog expired after %0d cycles", cycles);
        $finish;
      end
      cycles++;
    end
  endtask

  // Middle-ring point of one class, (192, 64) or (64, 192), after quarter turns
  function automatic cpx_t middle_point_turned(int class_index, int turn);
    cpx_t s;
    s.re = (class_index == 0) ? LEVEL_OUTER : LEVEL_INNER;
    s.im = (class_index == 0) ? LEVEL_INNER : LEVEL_OUTER;
    for (int i = 0; i < turn; i++) s = '{re: -s.im, im: s.re};
    return s;
  endfunction

  function automatic cpx_t middle_point(int class_index);
    return middle_point_turned(class_index, int'($urandom_range(3)));
  endfunction

  // Random invalid words. A gap of 1 to max_length words starts with a
  // chance of percent in 100, and single words outside gaps drop out at the
  // same rate.
  class mrd_cr_gaps;
    int percent;
    int max_length;
    int left;

    function new(int gap_percent, int gap_max_length);
      percent = gap_percent;
      max_length = gap_max_length;
      left = 0;
    endfunction

    function bit next_valid();
      bit valid;
      if (left == 0 && int'($urandom_range(99)) < percent)
        left = 1 + int'($urandom_range(max_length - 1));
      valid = (left == 0) && (int'($urandom_range(99)) >= percent);
      if (left > 0) left--;
      return valid;
    endfunction
  endclass

endpackage
