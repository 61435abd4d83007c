// CPU inject stream source with random tvalid
class tg_axis_source;
  tg_tb_frame queue[$];
  tg_tb_frame current;
  int beat;
  int beats;
  bit valid;
  logic [DATA_W-1:0] data;
  logic [LANES-1:0] keep;
  bit last;
  int valid_percent;
  tg_tb_random random;

  function new(int valid_percent, longint unsigned seed);
    this.valid_percent = valid_percent;
    random = new(seed);
    current = null;
    valid = 1'b0;
  endfunction

  function bit busy();
    return current != null || queue.size() != 0;
  endfunction

  function void load_beat();
    int base;
    base = beat * LANES;
    data = '0;
    keep = '0;
    for (int lane = 0; lane < LANES; lane++) begin
      if (base + lane < current.data.size()) begin
        data[8*lane+:8] = current.data[base+lane];
        keep[lane] = 1'b1;
      end
    end
    last = beat == beats - 1;
  endfunction

  // Handshake of the cycle that just ended
  function void sample (longint unsigned cycle, logic ready);
    if (!(valid && ready)) return;
    if (in_reset) $fdisplay(log_fd, "violation %0d s_axis accepted in reset", cycle);
    last_activity = cycle;
    if (beat == 0) $fdisplay(log_fd, "inj %0d %0d", current.id, cycle);
    valid = 1'b0;
    if (last) current = null;
    else beat++;
  endfunction

  function void drive(longint unsigned cycle);
    if (in_reset && current != null && beat > 0) begin
      $fdisplay(log_fd, "injabort %0d %0d", current.id, cycle);
      current = null;
      valid   = 1'b0;
    end
    if (current == null && queue.size() != 0 && queue[0].due(cycle)) begin
      current = queue.pop_front();
      beat = 0;
      beats = (current.data.size() + LANES - 1) / LANES;
    end
    if (current != null && !valid && random.percent(valid_percent)) begin
      load_beat();
      valid = 1'b1;
    end
  endfunction
endclass
