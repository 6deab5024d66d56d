// =============================================================================
// brg_tb_rs_cases.svh : singles-rate randoms tests, review cases and edges
// =============================================================================

    // ---- singles-rate randoms: review cases and edges ----------------------------
    task rs_cases(string name, output bit known);
      known = 1;
      case (name)
        default: known = 0;
      endcase
    endtask
