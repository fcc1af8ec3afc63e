// ============================================================================
// glj_model_gain.svh
// Gain word queue of the block, clock by clock
// ============================================================================

typedef struct {
  int ch;
  int unsigned block;
  int unsigned index;
  bit late;
} gain_slot_t;

class glj_model_gain;
  int num_channels;

  // One pending word per channel and one word on the stream
  bit pending[MAX_CHANNELS];
  gain_slot_t pending_word[MAX_CHANNELS];
  bit presented;
  gain_slot_t presented_word;
  int last_served;

  int unsigned late_count[MAX_CHANNELS];
  int unsigned replaced_count[MAX_CHANNELS];
  gain_slot_t accepted[MAX_CHANNELS][$];

  // Every word in the order of presentation, all channels
  gain_slot_t shown[$];

  function new(int channels);
    num_channels = channels;
    reset();
  endfunction

  function void reset();
    presented   = 0;
    last_served = num_channels - 1;
    shown.delete();
    for (int ch = 0; ch < MAX_CHANNELS; ch++) begin
      pending[ch] = 0;
      late_count[ch] = 0;
      replaced_count[ch] = 0;
      accepted[ch].delete();
    end
  endfunction

  // Counts restart when the AGC of the channel is enabled
  function void enable(int ch);
    late_count[ch] = 0;
    replaced_count[ch] = 0;
    accepted[ch].delete();
  endfunction

  static function int unsigned saturate(int unsigned count);
    return (count < MASK_HALF) ? count + 1 : count;
  endfunction

  function void block_end(glj_agc_block block);
    gain_slot_t word;
    word.ch = block.ch;
    word.block = block.number;
    word.index = block.apply_index;
    word.late = 0;
    if (pending[block.ch]) replaced_count[block.ch] = saturate(replaced_count[block.ch]);
    pending[block.ch] = 1;
    pending_word[block.ch] = word;
  endfunction

  // Transfer at the edge, then the next word presented
  function void clock(bit ready, int unsigned next_index[MAX_CHANNELS]);
    int ch;
    int unsigned arrived;
    if (presented && ready) begin
      accepted[presented_word.ch].push_back(presented_word);
      presented = 0;
    end
    if (presented) return;

    // Round robin from the channel after the last one presented, among the
    // words pending now
    for (int step = 1; step <= num_channels; step++) begin
      ch = (last_served + step) % num_channels;
      if (pending[ch]) break;
      ch = -1;
    end
    if (ch < 0) return;

    presented_word = pending_word[ch];
    arrived = (next_index[ch] - presented_word.index) & (INDEX_FIELD - 1);
    if (arrived < INDEX_FIELD / 2) begin
      presented_word.index = (next_index[ch] + GAIN_LEAD) & (INDEX_FIELD - 1);
      presented_word.late = 1;
      late_count[ch] = saturate(late_count[ch]);
    end
    pending[ch] = 0;
    presented   = 1;
    last_served = ch;
    shown.push_back(presented_word);
  endfunction
endclass
