class lia_tb_discriminator;

  localparam int MAX_CHANNELS = 672;

  typedef struct {
    int channel;
    int delta;
  } transition_t;

  int num_channels;
  int min_length = 6;
  int max_length = 30;
  int bounce_percent = 10;

  protected transition_t pending[int][$];
  protected int active[MAX_CHANNELS];
  protected bit [MAX_CHANNELS-1:0] level;

  function new(int channels);
    num_channels = channels;
    clear();
  endfunction

  function void clear();
    pending.delete();
    foreach (active[c]) active[c] = 0;
    level = '0;
  endfunction

  // a raw level high on one channel for samples start .. start+length-1
  function void add_pulse(int channel, int start, int length);
    transition_t rise;
    transition_t fall;
    if (length <= 0) return;
    rise.channel = channel;
    rise.delta   = 1;
    fall.channel = channel;
    fall.delta   = -1;
    pending[start].push_back(rise);
    pending[start+length].push_back(fall);
  endfunction

  // discriminator response to a charge arriving at one sample: time over threshold, bounce
  function void add_hit(int channel, int sample);
    int length = $urandom_range(max_length, min_length);
    add_pulse(channel, sample, length);
    if ($urandom_range(99, 0) < bounce_percent) begin
      int gap = $urandom_range(3, 1);
      add_pulse(channel, sample + length + gap, $urandom_range(2, 1));
    end
  endfunction

  // level of every channel during cycle t, cycles in order
  function bit [MAX_CHANNELS-1:0] level_at(int t);
    if (pending.exists(t)) begin
      for (int i = 0; i < pending[t].size(); i++) begin
        int c = pending[t][i].channel;
        active[c] += pending[t][i].delta;
        level[c] = active[c] > 0;
      end
      pending.delete(t);
    end
    return level;
  endfunction

  // drop transitions scheduled before cycle t (after a reset of the cycle count)
  function void restart();
    clear();
  endfunction

endclass
