// Frequency change, power and maintenance tests, included in pdc_top_env

    task run_lp_test(string name, output bit found);
      found = 1;
      case (name)
        default: found = 0;
      endcase
    endtask
