// Corner cases of recovery

  task automatic recovery_configure();
    case (test_name)
      default: ;
    endcase
  endtask

  task automatic recovery_run(output bit handled);
    handled = 1'b1;
    case (test_name)
      default: handled = 1'b0;
    endcase
  endtask

  task automatic recovery_finish();
    case (test_name)
      default: ;
    endcase
  endtask
