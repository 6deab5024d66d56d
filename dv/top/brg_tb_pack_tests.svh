// =============================================================================
// brg_tb_pack_tests.svh : list-mode compression tests, loads and formats
// =============================================================================

    // ---- list-mode compression: loads, formats and limits ----------------------
    task pack_tests(string name, output bit known);
      known = 1;
      case (name)
        default: known = 0;
      endcase
    endtask
