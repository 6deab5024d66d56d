// =============================================================================
// brg_coinc_tb_pkg.sv : coincidence transactions and list-mode scoreboard
// =============================================================================

package brg_coinc_tb_pkg;
  import brg_pkg::*;
  import brg_model_pkg::m_single_t;
  import brg_model_pkg::m_pair_t;

  // ---------------------------------------------------------------------------
  // Transactions
  // ---------------------------------------------------------------------------
  typedef struct {
    time_t                ts;
    logic [CRYSTAL_W-1:0] crystal;
    logic                 layer;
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

  // ---------------------------------------------------------------------------
  // Model transactions
  // ---------------------------------------------------------------------------
  function automatic m_single_t model_single(tb_single_t single);
    m_single_t record;
    record.ts          = longint'(single.ts);
    record.crystal     = int'(single.crystal);
    record.layer       = single.layer;
    record.energy      = int'(single.energy);
    record.origin      = single.origin;
    record.owned       = single.owned;
    record.trig_id     = -1;
    record.trig_coarse = longint'(single.ts) >> FRAC_W;
    return record;
  endfunction

  function automatic void model_pairs(m_pair_t pairs[$], output tb_pair_t expected[$]);
    expected.delete();
    foreach (pairs[i]) expected.push_back('{pairs[i].word, time_t'(pairs[i].t_open)});
  endfunction

  // A comparator pair against the model, in every field of the pair record.
  function automatic bit same_pair(m_pair_t expected, pair_t observed);
    return observed.crystal_a === CRYSTAL_W'(expected.crystal_a)
        && observed.crystal_b === CRYSTAL_W'(expected.crystal_b)
        && observed.layer_a === expected.layer_a && observed.layer_b === expected.layer_b
        && observed.energy_a === ENERGY_W'(expected.raw_energy_a)
        && observed.energy_b === ENERGY_W'(expected.raw_energy_b)
        && observed.tof === TOF_W'(expected.tof) && observed.ts === time_t'(expected.t_open);
  endfunction

  // format word of the settings at a RUN rise, with the clamps of the settings
  function automatic logic [LM_W-1:0] format_word(cfg_t cfg);
    logic [LM_W-1:0] word;
    word                          = '0;
    word[63:62]                   = LM_TAG;
    word[61:58]                   = TAG_FORMAT;
    word[56]                      = cfg.lm_doi;
    word[55]                      = cfg.lm_compress;
    word[51:48]                   = cfg.sector_id;
    word[47:44]                   = cfg.lm_eshift;
    word[42:40]                   = cfg.lm_tof_shift;
    word[39:36]                   = (cfg.lm_tof_short < 4) ? 4'd4 : cfg.lm_tof_short;
    word[32]                      = cfg.lm_e_drop;
    word[30:28]                   = (cfg.lm_e_short == 0) ? 3'd1 : cfg.lm_e_short;
    word[27:20]                   = cfg.lm_e_base;
    word[15:0]                    = (cfg.lm_flush == 0) ? 16'd1 : cfg.lm_flush;
    return word;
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
    logic     [LM_W-1:0] formats_expected    [$];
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

    // -------------------------------------------------------------------------
    // Packed words
    // -------------------------------------------------------------------------
    // Replaces the packed words by the coincidence words that their records
    // restore, each in the place of the packed word in which it ends. No record
    // straddles a tag, so the order checks below apply unchanged.
    longint packed_words;
    longint records;
    bit     stream_bits[$];
    int     stream_pos;

    function logic [63:0] take_bits(int count);
      logic [63:0] value;
      value = '0;
      for (int i = 0; i < count; i++) begin
        if (stream_pos >= stream_bits.size()) return value;
        value = {value[62:0], stream_bits[stream_pos]};
        stream_pos++;
      end
      return value;
    endfunction

    function void unpack(logic [LM_W-1:0] format);
      logic [LM_W-1:0] restored[int][$];
      logic [LM_W-1:0] kept    [$];
      int              word_at [$];
      bit              layer;
      int              tof_shift;
      int              tof_short;
      bit              e_drop;
      int              e_short;
      int              e_base;
      int              e_long;
      logic [3:0]      sector;

      layer     = format[TAG_FORMAT_BIT];
      sector    = format[FMT_SECTOR_LSB+:4];
      tof_shift = int'(format[FMT_TOF_SHIFT_LSB+:3]);
      tof_short = int'(format[FMT_TOF_SHORT_LSB+:4]);
      e_drop    = format[FMT_E_DROP_BIT];
      e_short   = int'(format[FMT_E_SHORT_LSB+:3]);
      e_base    = int'(format[FMT_E_BASE_LSB+:8]);
      e_long    = layer ? 7 : 8;

      // payload bits in the order written
      stream_bits.delete();
      foreach (words[i]) begin
        if (words[i][63:62] != LM_PROMPT) continue;
        word_at.push_back(i);
        for (int b = PACK_PAYLOAD_W - 1; b >= 0; b--) stream_bits.push_back(words[i][b]);
      end
      packed_words = word_at.size();
      records      = 0;
      stream_pos   = 0;

      while (stream_pos < stream_bits.size()) begin
        logic [14:0]     local_address;
        logic [14:0]     remote;
        logic [14:0]     crystal_a;
        logic [14:0]     crystal_b;
        logic [1:0]      layers;
        logic [15:0]     tof;
        logic [63:0]     code;
        logic [7:0]      energy  [2];
        logic [LM_W-1:0] word;
        bit              kind;
        int              first;

        first = stream_pos / PACK_PAYLOAD_W;
        if (stream_pos % PACK_PAYLOAD_W == 0 && !words[word_at[first]][PACK_START_BIT]) begin
          fail($sformatf("packed word %016h begins a record without its start flag",
                         words[word_at[first]]));
        end

        // a 0 header pads the rest of the word
        if (take_bits(1) == 0) begin
          stream_pos = (first + 1) * PACK_PAYLOAD_W;
          continue;
        end
        kind          = take_bits(1);
        local_address = {sector, 11'(take_bits(11))};
        remote        = 15'(take_bits(15));
        layers        = layer ? 2'(take_bits(2)) : 2'b00;
        if (take_bits(1) == 0) begin
          code = take_bits(tof_short) << (64 - tof_short);
          tof  = 16'($signed(code) >>> (64 - tof_short));
        end else begin
          tof = 16'(take_bits(16));
        end
        tof = tof << tof_shift;
        foreach (energy[m]) begin
          if (e_drop) energy[m] = 0;
          else if (take_bits(1) == 0) energy[m] = 8'(e_base + int'(take_bits(e_short)));
          else energy[m] = 8'(take_bits(e_long));
        end
        if (stream_pos > stream_bits.size()) begin
          fail("packed stream ends inside a record");
          break;
        end
        for (int w = first + 1; w <= (stream_pos - 1) / PACK_PAYLOAD_W; w++) begin
          if (words[word_at[w]][PACK_START_BIT]) begin
            fail($sformatf("start flag of %016h inside a record", words[word_at[w]]));
          end
        end

        crystal_a = (local_address < remote) ? local_address : remote;
        crystal_b = (local_address < remote) ? remote : local_address;
        if (layer) begin
          word = {1'b0, kind, crystal_a, crystal_b, tof, layers[1], energy[0][6:0], layers[0],
                  energy[1][6:0]};
        end else begin
          word = {1'b0, kind, crystal_a, crystal_b, tof, energy[0], energy[1]};
        end
        restored[word_at[(stream_pos-1)/PACK_PAYLOAD_W]].push_back(word);
        records++;
      end

      foreach (words[i]) begin
        if (words[i][63:62] != LM_PROMPT) kept.push_back(words[i]);
        else if (restored.exists(i)) kept = {kept, restored[i]};
      end
      words = kept;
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
      int      formats;
      bit      coincidence_seen;
      bit [1:0] format_bits;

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
      formats          = 0;
      coincidence_seen = 0;
      format_bits      = 2'b00;

      foreach (words[i]) begin
        logic [LM_W-1:0] word;
        word = words[i];
        if (word[63:62] == LM_TAG) begin
          coarse_t tag_time;
          tag_time = word[COARSE_W-1:0];
          unique case (word[61:58])
            TAG_TIME: begin
              time_tags++;
              if (word[57] != 0 || word[54:44] != 0) begin
                fail($sformatf("time tag %016h has stray bits", word));
              end
              if (word[56:55] != format_bits) begin
                fail($sformatf("time tag %016h without the format in use", word));
              end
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
            // Every rise is followed by its format word ahead of any
            // coincidence word or tag of the run.
            TAG_FORMAT: begin
              if (formats >= formats_expected.size()) begin
                fail($sformatf("format word %016h without a RUN rise", word));
              end else if (word != formats_expected[formats]) begin
                fail($sformatf("format word %016h, expected %016h", word,
                               formats_expected[formats]));
              end
              if (coincidence_seen || time_tags != 0 || gate_tags != 0) begin
                fail($sformatf("format word %016h after words of its run", word));
              end
              formats++;
              format_bits = word[56:55];
            end
            default: fail($sformatf("unknown tag %016h", word));
          endcase

          // prompt neighbours of a time or gating tag
          if (word[61:58] == TAG_TIME || word[61:58] == TAG_GATE) begin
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
        end else if (word[63:62] == LM_PROMPT || word[63:62] == LM_DELAYED) begin
          coincidence_seen = 1;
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
      if (formats != formats_expected.size()) begin
        fail($sformatf("%0d format words for %0d RUN rises", formats, formats_expected.size()));
      end
      gate_missing += longint'(gate_times.size()) - gate_next;
    endfunction
  endclass

endpackage
