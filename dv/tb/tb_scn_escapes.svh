// Directed tests of lockstep and recovery escapes

  task automatic escapes_configure();
    case (test_name)
      default: ;
    endcase
  endtask

  task automatic escapes_run(output bit handled);
    handled = 1'b1;
    case (test_name)
      default: handled = 1'b0;
    endcase
  endtask

  task automatic escapes_finish();
    case (test_name)
      default: ;
    endcase
  endtask
