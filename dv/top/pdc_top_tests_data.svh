// Data path, reset and throughput tests, included in pdc_top_env

    task run_data_test(string name, output bit found);
      found = 1;
      case (name)
        default: found = 0;
      endcase
    endtask
