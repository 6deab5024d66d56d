// =============================================================================
// brg_tb_fine_tests.svh : fine table and code-density build tests
// =============================================================================

    task fine_tests(string name, output bit known);
      known = 1;
      case (name)
        "fine_table": test_fine_table();
        default:      known = 0;
      endcase
      if (known) $display("%s: ended at clock %0d", name, vif.cycle);
    endtask

    // =========================================================================
    // Settings
    // =========================================================================
    localparam int FINE_PATTERN_BLOCK = 0;
    localparam int FINE_OTHER_BLOCK   = 7;
    localparam int FINE_BUILDS        = 3;
    localparam int FINE_PHOTON_GAP    = 100;
    localparam int FINE_REMOTE_EVERY  = 4;

    // bin limit, and a bin and the rounding unit of twice the count at CD_LOG2 24
    localparam int     CD_BIN_MAX      = (1 << CD_COUNT_W) - 1;
    localparam int     CD_WIDE_BIN     = 140000;
    localparam longint CD_WIDE_ULP     = longint'(1) << (CD_LOG2_HIGH - FINE_W + 1);

    // block and CD_LOG2 of each build
    int fine_build_block[FINE_BUILDS] = '{1, 4, 6};
    int fine_build_log2[FINE_BUILDS]  = '{12, 16, 24};

    // bins of the builds that met each case of the rounding
    int fine_odd_bins;
    int fine_ties;
    int fine_clamped;

    // =========================================================================
    // Table 5 patterns
    // =========================================================================
    // Entries at the ends of the range and next to the rounding points of the timestamp,
    // walking ones and zeros, then random values
    function int fine_pattern(int addr);
      int code;
      code = addr % CD_BINS;
      if (addr / CD_BINS == FINE_PATTERN_BLOCK) begin
        case (code)
          0:       return 16'h0000;
          1:       return 16'hffff;
          2:       return 16'hfff8;
          3:       return 16'hfff7;
          4:       return 16'h0008;
          5:       return 16'h0007;
          6:       return 16'h8000;
          7:       return 16'h7ff8;
          8:       return 16'h7ff7;
          9:       return 16'haaaa;
          10:      return 16'h5555;
          default: ;
        endcase
        if (code >= 16 && code < 32) return 1 << (code - 16);
        if (code >= 32 && code < 48) return 16'hffff ^ (1 << (code - 32));
      end
      return $urandom_range(0, FINE_ENTRY_MAX);
    endfunction

    // every entry written with ones above bit 15, which the table drops
    task fine_write_patterns();
      int data[$];
      int seen[$];
      int wrong;
      for (int a = 0; a < TBL_FINE_SIZE; a++) data.push_back(fine_pattern(a) | 32'hbeef_0000);
      env.table_write(TBL_FINE, 0, data);
      env.apb.table_read(TBL_FINE, 0, TBL_FINE_SIZE, seen);
      wrong = 0;
      foreach (data[a]) begin
        if (seen[a] == (data[a] & FINE_ENTRY_MAX) && env.mcfg.fine[a] == seen[a]) continue;
        if (wrong < 8) begin
          env.fail($sformatf("FINE[%0d] reads 0x%08h, written 0x%08h, mirror 0x%04h", a, seen[a],
                             data[a], env.mcfg.fine[a]));
        end
        wrong++;
      end
      if (wrong > 8) env.fail($sformatf("%0d FINE entries read back wrong", wrong));
      $display("fine table: %0d entries written and read back", TBL_FINE_SIZE);
    endtask

    // =========================================================================
    // Code-density bins
    // =========================================================================
    // Bins of one build. At 12 and 16 they come to the total with odd counts among them.
    // At 24 each bin is set so that twice the bins below plus its own falls at the half
    // of the build's unit, just under or just over it in turn, and the bins pass the
    // total before the last code, so the top codes clamp.
    function void fine_bins(int log2, output int counts[CD_BINS]);
      longint total;
      longint below;
      longint twice;
      int     wanted;
      foreach (counts[c]) counts[c] = 0;
      total = longint'(1) << log2;
      below = 0;
      case (log2)
        12: for (int c = 0; c < 100; c++) counts[c] = 1 + (c * 37) % 61;
        16: for (int c = 0; c < 110; c++) counts[c] = 1 + (c * 613) % 1021;
        default: begin
          for (int c = 0; c < 124; c++) begin
            case (c % 4)
              0:       wanted = int'(CD_WIDE_ULP / 2);
              1:       wanted = int'(CD_WIDE_ULP / 2) - 1;
              2:       wanted = int'(CD_WIDE_ULP / 2) + 1;
              default: wanted = -1;
            endcase
            counts[c] = CD_WIDE_BIN + c * 97;
            if (wanted >= 0) begin
              twice   = 2 * below + longint'(counts[c]);
              counts[c] += int'((longint'(wanted) - twice % CD_WIDE_ULP + CD_WIDE_ULP) % CD_WIDE_ULP);
            end
            below += longint'(counts[c]);
          end
          return;
        end
      endcase
      foreach (counts[c]) below += longint'(counts[c]);
      for (int c = 0; c < CD_BINS && below < total; c++) begin
        if (counts[c] != 0) continue;
        counts[c] = int'(total - below);
        below   = total;
      end
    endfunction

    // Which cases of the rounding a build met: an odd bin, a tie that rounds up, and a
    // centre clamped at the largest entry although its bin was counted
    function void fine_cover_build(int counts[CD_BINS], int log2);
      longint below;
      longint twice;
      longint exact;
      below = 0;
      foreach (counts[c]) begin
        twice = 2 * below + longint'(counts[c]);
        exact = (twice << (FINE_W - 1));
        if (counts[c] % 2 == 1) fine_odd_bins++;
        if (log2 > FINE_W - 1 && exact % (longint'(1) << log2) == (longint'(1) << (log2 - 1))) begin
          fine_ties++;
        end
        if (counts[c] > 0 && ((exact + (longint'(1) << (log2 - 1))) >> log2) > FINE_ENTRY_MAX) begin
          fine_clamped++;
        end
        below += longint'(counts[c]);
      end
    endfunction

    // Bins written through the window and read back, CD_BUILD run, and the built entries
    // against their centres and the model's build. Another block's entries must stay.
    task fine_build(int block, int log2);
      bit [31:0] irq_status;
      int counts[CD_BINS];
      int built[CD_BINS];
      int data[$];
      int kept[$];
      string label;

      label = $sformatf("build at CD_LOG2 %0d", log2);
      env.reg_write(REG_CD_BLOCK, 32'(block));
      env.reg_write(REG_CD_LOG2, 32'(log2));
      env.reg_write(REG_CMD, 32'(1) << CMD_CD_CLEAR);
      env.model.tdc.cd_clear();
      env.wait_idle();

      fine_bins(log2, counts);
      fine_cover_build(counts, log2);
      data.delete();
      foreach (counts[c]) begin
        if (counts[c] > CD_BIN_MAX) $fatal(1, "%s: bin %0d above 24 bits", label, c);
        data.push_back(counts[c]);
        env.model.tdc.cd_bins[c] = counts[c];
      end
      env.apb.table_write(TBL_CDHIST, 0, data);
      env.apb.table_read(TBL_CDHIST, 0, CD_BINS, kept);
      foreach (kept[c]) begin
        if (kept[c] != counts[c]) begin
          env.fail($sformatf("%s: CDHIST[%0d] reads %0d, written %0d", label, c, kept[c], counts[c]));
        end
      end

      env.apb.table_read(TBL_FINE, FINE_OTHER_BLOCK * CD_BINS, CD_BINS, kept);
      env.reg_write(REG_CMD, 32'(1) << CMD_CD_BUILD);
      env.wait_idle();
      env.apb.read(REG_IRQ_STATUS, irq_status);
      if (irq_status[IRQ_CMD_IGNORED]) env.fail($sformatf("%s: CD_BUILD ignored at idle", label));

      cd_expect_build(block, log2, label, built);
      env.apb.table_read(TBL_FINE, block * CD_BINS, CD_BINS, data);
      foreach (data[c]) begin
        if (data[c] != built[c]) begin
          env.fail($sformatf("%s: FINE[%0d] reads %0d, bin centre %0d", label,
                             block * CD_BINS + c, data[c], built[c]));
        end
      end
      env.apb.table_read(TBL_FINE, FINE_OTHER_BLOCK * CD_BINS, CD_BINS, data);
      foreach (data[c]) begin
        if (data[c] != kept[c]) begin
          env.fail($sformatf("%s: FINE[%0d] of block %0d changed from %0d to %0d", label,
                             FINE_OTHER_BLOCK * CD_BINS + c, FINE_OTHER_BLOCK, kept[c], data[c]));
        end
      end
      $display("%s: block %0d, entries %0d %0d %0d ... %0d", label, block, built[0], built[1],
               built[2], built[CD_BINS-1]);
    endtask

    // =========================================================================
    // Hits on the loaded and built entries
    // =========================================================================
    // One photon on every code of each block given, the blocks in turn, with a remote
    // partner now and then. The scoreboard checks every single's timestamp.
    task fine_photons(int blocks[$], output longint unsigned last);
      longint unsigned t;
      int n;
      int crystal;
      t = vif.now + 400;
      t = t - ((t - longint'(env.scanner.strobe_phase)) & 3);
      n = 0;
      for (int code = 0; code < CD_BINS; code++) begin
        foreach (blocks[i]) begin
          crystal = 16 * (2 + code % 12) + 2 + (code / 12) % 12;
          photon(blocks[i], crystal, 511.0, t, (code << 5) + 16);
          if (n % FINE_REMOTE_EVERY == 0) remote(0, t + 1, 300, 505.0);
          t += FINE_PHOTON_GAP;
          n++;
        end
      end
      last = t;
    endtask

    task test_fine_table();
      longint unsigned last;
      int blocks[$];
      int singles[NUM_BLOCKS];

      imports(1, 8'h01);
      knobs.pileup_percent = 0;
      env.bring_up();
      fine_write_patterns();
      fine_odd_bins = 0;
      fine_ties     = 0;
      fine_clamped  = 0;
      foreach (fine_build_block[i]) fine_build(fine_build_block[i], fine_build_log2[i]);
      $display("fine table: %0d odd bins, %0d ties, %0d clamped centres of counted bins",
               fine_odd_bins, fine_ties, fine_clamped);
      if (fine_odd_bins == 0 || fine_ties == 0 || fine_clamped == 0) begin
        env.fail("fine table: the builds missed a case of the rounding");
      end

      blocks = '{FINE_PATTERN_BLOCK, fine_build_block[0], fine_build_block[1], fine_build_block[2]};
      env.set_run(1);
      fine_photons(blocks, last);
      while (coarse_diff(vif.now, last + 400) < 0) @(posedge vif.clk);
      env.drain_and_check();

      foreach (singles[b]) singles[b] = 0;
      foreach (env.model.local_q[i]) singles[(env.model.local_q[i].crystal >> 8) & 7]++;
      foreach (blocks[i]) begin
        $display("fine table: block %0d, %0d singles", blocks[i], singles[blocks[i]]);
        if (singles[blocks[i]] < CD_BINS - 4) begin
          env.fail($sformatf("fine table: %0d singles of block %0d for %0d codes", singles[blocks[i]],
                             blocks[i], CD_BINS));
        end
      end
    endtask
