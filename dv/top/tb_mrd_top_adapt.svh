// Equalizer adaptation and timing recovery tests, included in tb_mrd_top

// Plant and default changes of this group's tests, after the plant is made
function automatic void setup_adapt_test(string name);
  case (name)
    default: ;
  endcase
endfunction

// Extra cycles for the watchdog
function automatic longint adapt_test_cycles(string name);
  case (name)
    default: return 0;
  endcase
endfunction

task automatic run_adapt_test(string name, output bit handled);
  case (name)
    default: handled = 1'b0;
  endcase
endtask
