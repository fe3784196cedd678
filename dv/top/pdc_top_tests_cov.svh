// Tests that reach the cover points and design lines the other tests leave out, included in
// pdc_top_env

    task run_cov_test(string name, output bit found);
      found = 1;
      case (name)
        default: found = 0;
      endcase
    endtask
