// =============================================================================
// brg_tb_pack_cases.svh : list-mode compression tests, review cases and edges
// =============================================================================

    // ---- list-mode compression: review cases and edges -------------------------
    task pack_cases(string name, output bit known);
      known = 1;
      case (name)
        default: known = 0;
      endcase
    endtask
