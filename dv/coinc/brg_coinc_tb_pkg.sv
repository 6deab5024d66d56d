// =============================================================================
// brg_coinc_tb_pkg.sv : coincidence reference model and scoreboard
// =============================================================================

package brg_coinc_tb_pkg;
  import brg_pkg::*;

  // ---------------------------------------------------------------------------
  // Transactions
  // ---------------------------------------------------------------------------
  typedef struct {
    time_t                ts;
    logic [CRYSTAL_W-1:0] crystal;
    logic [ENERGY_W-1:0]  energy;
    int                   origin;
    bit                   owned;
  } tb_single_t;

  typedef struct {
    logic [LM_W-1:0] word;
    time_t           ts;
  } tb_pair_t;

  // signed distance of two times, for times closer than half the range
  function automatic longint time_distance(time_t a, time_t b);
    time_t difference;
    difference = a - b;
    return longint'($signed(difference));
  endfunction

  function automatic longint coarse_distance(coarse_t a, coarse_t b);
    coarse_t difference;
    difference = a - b;
    return longint'($signed(difference));
  endfunction

  function automatic logic [LM_ENERGY_W-1:0] word_energy(logic [ENERGY_W-1:0] energy,
                                                         logic [3:0] shift);
    int unsigned shifted;
    shifted = 32'(energy) >> shift;
    return (shifted > 255) ? 8'hFF : shifted[7:0];
  endfunction

  // ---------------------------------------------------------------------------
  // One window comparator, written from the coincidence rules
  // ---------------------------------------------------------------------------
  class coinc_model;
    cfg_t             cfg;
    logic       [1:0] kind;
    tb_pair_t         pairs       [            $];
    longint           counters    [COINC_NUM_CNT];
    bit               open;
    time_t            open_time;
    tb_single_t       members     [            $];
    bit               held;
    int               held_first;
    int               held_second;

    function new(cfg_t cfg, logic [1:0] kind);
      this.cfg  = cfg;
      this.kind = kind;
      foreach (counters[i]) counters[i] = 0;
      open = 0;
      held = 0;
    endfunction

    function bit is_local(tb_single_t single);
      return single.origin == 0;
    endfunction

    function bit fan_accepts(tb_single_t import_single);
      logic [SECTOR_W-1:0] offset;
      offset = import_single.crystal[CRYSTAL_W-1-:SECTOR_W] - cfg.sector_id;
      return cfg.fan[offset];
    endfunction

    function bit valid_pair(tb_single_t a, tb_single_t b);
      if (is_local(a) == is_local(b)) return 0;
      return fan_accepts(is_local(a) ? b : a);
    endfunction

    function void close_group();
      longint local_count;
      longint import_count;
      local_count  = 0;
      import_count = 0;
      foreach (members[i]) begin
        if (is_local(members[i])) local_count++;
        else import_count++;
      end
      if (held) begin
        tb_single_t first;
        tb_single_t second;
        tb_single_t import_member;
        first         = members[held_first];
        second        = members[held_second];
        import_member = is_local(first) ? second : first;
        if (import_member.owned) begin
          tb_single_t a;
          tb_single_t b;
          tb_pair_t   pair;
          longint     tof;
          if (first.crystal < second.crystal || (first.crystal == second.crystal && is_local(
                  first
              ))) begin
            a = first;
            b = second;
          end else begin
            a = second;
            b = first;
          end
          tof = time_distance(a.ts, b.ts) >>> 1;
          pair.word = {
            kind,
            a.crystal,
            b.crystal,
            tof[15:0],
            word_energy(a.energy, cfg.lm_eshift),
            word_energy(b.energy, cfg.lm_eshift)
          };
          pair.ts = open_time;
          pairs.push_back(pair);
          counters[COINC_CNT_PAIRS]++;
        end else begin
          counters[COINC_CNT_ELSEWHERE]++;
        end
        counters[COINC_CNT_MULT_LOCAL] += local_count - 1;
        counters[COINC_CNT_MULT_IMPORT] += import_count - 1;
      end else begin
        counters[COINC_CNT_UNP_LOCAL] += local_count;
        counters[COINC_CNT_UNP_IMPORT] += import_count;
      end
      members.delete();
      open = 0;
      held = 0;
    endfunction

    function void add(tb_single_t single);
      longint span;
      span = longint'(cfg.window) * 4096;
      if (open && time_distance(single.ts, open_time) < span) begin
        if (members.size() < GROUP_SIZE) begin
          int partner;
          partner = -1;
          foreach (members[i]) begin
            if (partner < 0 && valid_pair(members[i], single)) partner = i;
          end
          members.push_back(single);
          if (partner >= 0 && (!held || partner < held_first)) begin
            held        = 1;
            held_first  = partner;
            held_second = members.size() - 1;
          end
        end else if (is_local(single)) begin
          counters[COINC_CNT_OVF_LOCAL]++;
        end else begin
          counters[COINC_CNT_OVF_IMPORT]++;
        end
      end else begin
        if (open) close_group();
        open      = 1;
        open_time = single.ts;
        members.push_back(single);
      end
    endfunction

    function void finish();
      if (open) close_group();
    endfunction
  endclass

  // ---------------------------------------------------------------------------
  // Delayed stream: shifted local singles merged with import singles
  // ---------------------------------------------------------------------------
  function automatic void delayed_stream(input tb_single_t singles[$], input int delay,
                                         input time_t base, output tb_single_t delayed[$]);
    tb_single_t locals [$];
    tb_single_t imports[$];
    delayed.delete();
    foreach (singles[i]) begin
      tb_single_t single;
      single = singles[i];
      if (single.origin == 0) begin
        single.ts = single.ts + (time_t'(delay) << FRAC_W);
        locals.push_back(single);
      end else begin
        imports.push_back(single);
      end
    end
    while (locals.size() > 0 || imports.size() > 0) begin
      if (imports.size() == 0
          || (locals.size() > 0 && (locals[0].ts - base) <= (imports[0].ts - base))) begin
        delayed.push_back(locals.pop_front());
      end else begin
        delayed.push_back(imports.pop_front());
      end
    end
  endfunction

  // ---------------------------------------------------------------------------
  // List-mode scoreboard
  // ---------------------------------------------------------------------------
  class lm_scoreboard;
    logic     [LM_W-1:0] words               [$];
    tb_pair_t            prompt_expected     [$];
    tb_pair_t            delayed_expected    [$];
    longint              snapshot_values[int]    [NUM_CNT];
    coarse_t             gate_times          [$];
    bit                  gate_rising         [$];
    int                  errors;
    longint              prompt_missing;
    longint              delayed_missing;
    longint              time_missing;
    longint              gate_missing;
    longint              snapshot_missing;
    longint              drop_tag_sum;
    longint              time_tags;
    longint              gate_tags;
    longint              snapshot_words;
    longint              tag_interval;

    function new();
      errors = 0;
    endfunction

    function void fail(string message);
      errors++;
      $error("%s", message);
    endfunction

    // received words of one kind must be the expected ones in order, some missing
    function longint match_pairs(logic [1:0] kind, tb_pair_t expected[$], ref time_t stamp[int]);
      longint next;
      longint missing;
      next    = 0;
      missing = 0;
      foreach (words[i]) begin
        if (words[i][63:62] != kind) continue;
        while (next < longint'(expected.size()) && expected[next].word != words[i]) begin
          next++;
          missing++;
        end
        if (next == longint'(expected.size())) begin
          fail($sformatf("unexpected kind %0d word %016h at position %0d", kind, words[i], i));
          return missing;
        end
        stamp[i] = expected[next].ts;
        next++;
      end
      return missing + (longint'(expected.size()) - next);
    endfunction

    function void check();
      time_t   prompt_stamp  [int];
      time_t   delayed_stamp [int];
      coarse_t last_time_tag;
      bit      time_tag_seen;
      longint  gate_next;
      longint  snap_sequence;
      longint  snap_index;
      bit      snap_open;

      prompt_missing   = match_pairs(LM_PROMPT, prompt_expected, prompt_stamp);
      delayed_missing  = match_pairs(LM_DELAYED, delayed_expected, delayed_stamp);

      time_missing     = 0;
      gate_missing     = 0;
      snapshot_missing = 0;
      drop_tag_sum     = 0;
      time_tags        = 0;
      gate_tags        = 0;
      snapshot_words   = 0;
      time_tag_seen    = 0;
      gate_next        = 0;
      snap_open        = 0;

      foreach (words[i]) begin
        logic [LM_W-1:0] word;
        word = words[i];
        if (word[63:62] == LM_TAG) begin
          coarse_t tag_time;
          tag_time = word[COARSE_W-1:0];
          unique case (word[61:58])
            TAG_TIME: begin
              time_tags++;
              if (word[57:44] != 0) fail($sformatf("time tag %016h has stray bits", word));
              if (time_tag_seen) begin
                longint step;
                step = coarse_distance(tag_time, last_time_tag);
                if (step <= 0 || (step % tag_interval) != 0) begin
                  fail($sformatf("time tag %0d after %0d", tag_time, last_time_tag));
                end else begin
                  time_missing += step / tag_interval - 1;
                end
              end
              last_time_tag = tag_time;
              time_tag_seen = 1;
            end
            TAG_GATE: begin
              gate_tags++;
              while (gate_next < longint'(gate_times.size())
                     && !(gate_rising[gate_next] == word[57]
                          && coarse_distance(
                  tag_time, gate_times[gate_next]
              ) >= 1 && coarse_distance(
                  tag_time, gate_times[gate_next]
              ) <= 4)) begin
                gate_next++;
                gate_missing++;
              end
              if (gate_next == longint'(gate_times.size())) begin
                fail($sformatf("unexpected gating tag %016h", word));
              end else begin
                gate_next++;
              end
            end
            TAG_DROP: begin
              if (word[57:32] != 0) fail($sformatf("drop tag %016h has stray bits", word));
              drop_tag_sum += longint'(word[31:0]);
            end
            default: fail($sformatf("unknown tag %016h", word));
          endcase

          // prompt neighbours of a time or gating tag
          if (word[61:58] != TAG_DROP) begin
            for (int j = i - 1; j >= 0; j--) begin
              if (prompt_stamp.exists(j)) begin
                if (coarse_distance(prompt_stamp[j][TIME_W-1:FRAC_W], tag_time) >= 0) begin
                  fail($sformatf(
                       "prompt word %0d (time %0d) before tag %0d",
                       j,
                       prompt_stamp[j][TIME_W-1:FRAC_W],
                       tag_time
                       ));
                end
                break;
              end
            end
            for (int j = i + 1; j < words.size(); j++) begin
              if (prompt_stamp.exists(j)) begin
                if (coarse_distance(prompt_stamp[j][TIME_W-1:FRAC_W], tag_time) < 0) begin
                  fail($sformatf(
                       "prompt word %0d (time %0d) after tag %0d",
                       j,
                       prompt_stamp[j][TIME_W-1:FRAC_W],
                       tag_time
                       ));
                end
                break;
              end
            end
          end
        end else if (word[63:62] == LM_SNAPSHOT) begin
          longint snap_number;
          longint index;
          snapshot_words++;
          snap_number = longint'(word[55:48]);
          index    = longint'(word[61:56]);
          if (word[47:32] != 0) fail($sformatf("snapshot word %016h has stray bits", word));
          if (!snap_open || snap_number != snap_sequence || index <= snap_index) begin
            if (snap_open) snapshot_missing += longint'(NUM_CNT) - 1 - snap_index;
            snapshot_missing += index;
            snap_open     = 1;
            snap_sequence = snap_number;
          end else begin
            snapshot_missing += index - snap_index - 1;
          end
          snap_index = index;
          if (!snapshot_values.exists(int'(snap_number))) begin
            fail($sformatf("snapshot %0d was never latched", snap_number));
          end else if (word[31:0] != 32'(snapshot_values[int'(snap_number)][int'(index)])) begin
            fail($sformatf(
                 "snapshot %0d counter %0d: %0d, latched %0d",
                 snap_number,
                 index,
                 word[31:0],
                 32'(snapshot_values[int'(snap_number)][int'(index)])
                 ));
          end
        end
      end
      if (snap_open) snapshot_missing += longint'(NUM_CNT) - 1 - snap_index;
      gate_missing += longint'(gate_times.size()) - gate_next;
    endfunction
  endclass

endpackage
