// ============================================================================
// glj_accuracy_capture.svh
// Design and model records gathered by channel and run
// ============================================================================

class glj_acc_capture;
  glj_record_vif vif;
  glj_model model;

  // Design records as they leave m_axis_rec
  logic [127:0] words[$];
  glj_top_record seen[MAX_CHANNELS][$];
  int unsigned lost_events[MAX_CHANNELS];

  // Model track records with the FLL correction in force over their interval
  glj_exp_record expected[MAX_CHANNELS][$];
  real expected_fll[MAX_CHANNELS][$];
  glj_exp_record last_taken[MAX_CHANNELS];

  function new(glj_record_vif records, glj_model reference_model);
    vif   = records;
    model = reference_model;
    foreach (lost_events[ch]) begin
      lost_events[ch] = 0;
      last_taken[ch]  = null;
    end
  endfunction

  // ==========================================================================
  // Monitor
  // ==========================================================================

  task run();
    forever begin
      @(vif.monitor_cb);
      if (vif.monitor_cb.i_rst_n && vif.monitor_cb.tvalid && vif.monitor_cb.tready) begin
        words.push_back(vif.monitor_cb.tdata);
        if (vif.monitor_cb.tlast) begin
          take_design();
          words.delete();
        end
      end
      poll_model();
    end
  endtask

  function void take_design();
    glj_top_record got;
    got = new(words);
    if (got.ch >= MAX_CHANNELS) return;
    seen[got.ch].push_back(got);
    if (got.kind == KIND_EVENT && got.event_code == EV_LOCK_LOST) lost_events[got.ch]++;
  endfunction

  // The scoreboard pops model records when the design's arrive, which is
  // always many clocks later, so every track record is seen here first.
  function void poll_model();
    int start;
    for (int ch = 0; ch < model.num_channels; ch++) begin
      start = 0;
      foreach (model.chan[ch].records[k]) begin
        if (model.chan[ch].records[k] == last_taken[ch]) start = k + 1;
      end
      for (int k = start; k < model.chan[ch].records.size(); k++) begin
        last_taken[ch] = model.chan[ch].records[k];
        if (last_taken[ch].kind != KIND_TRACK) continue;
        expected[ch].push_back(last_taken[ch]);
        expected_fll[ch].push_back(model.chan[ch].interval_fll);
      end
    end
  endfunction

  // ==========================================================================
  // Lookup by generation and interval
  // ==========================================================================

  function glj_top_record design_track(int ch, int gen, int unsigned interval);
    foreach (seen[ch][k]) begin
      if (seen[ch][k].kind == KIND_TRACK && seen[ch][k].gen == gen
          && seen[ch][k].interval == interval) begin
        return seen[ch][k];
      end
    end
    return null;
  endfunction

  function glj_exp_record model_track(int ch, int gen, int unsigned interval, output real fll);
    fll = 0.0;
    foreach (expected[ch][k]) begin
      if (expected[ch][k].gen == gen && expected[ch][k].interval == interval) begin
        fll = expected_fll[ch][k];
        return expected[ch][k];
      end
    end
    return null;
  endfunction

  function int design_count(int ch, int gen);
    int count;
    count = 0;
    foreach (seen[ch][k]) begin
      if (seen[ch][k].kind == KIND_TRACK && seen[ch][k].gen == gen) count++;
    end
    return count;
  endfunction

  function int model_count(int ch, int gen);
    int count;
    count = 0;
    foreach (expected[ch][k]) begin
      if (expected[ch][k].gen == gen) count++;
    end
    return count;
  endfunction

  // Track records of a run whose code or frequency lock flag is clear
  function int unlocked(int ch, int gen, bit frequency);
    int count;
    count = 0;
    foreach (seen[ch][k]) begin
      if (seen[ch][k].kind != KIND_TRACK || seen[ch][k].gen != gen) continue;
      if (frequency ? !seen[ch][k].freq_lock : !seen[ch][k].code_lock) count++;
    end
    return count;
  endfunction
endclass
