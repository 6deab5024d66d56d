// =============================================================================
// brg_tb_rs_tests.svh : singles-rate randoms tests, loads and estimates
// =============================================================================

    // ---- singles-rate randoms: loads and estimates -------------------------------
    task rs_tests(string name, output bit known);
      known = 1;
      case (name)
        default: known = 0;
      endcase
    endtask
