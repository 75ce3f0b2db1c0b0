// Sensor and memory upset scenarios

  task automatic sensors_configure();
    case (test_name)
      default: ;
    endcase
  endtask

  task automatic sensors_run(output bit handled);
    handled = 1'b1;
    case (test_name)
      default: handled = 1'b0;
    endcase
  endtask

  task automatic sensors_finish();
    case (test_name)
      default: ;
    endcase
  endtask
