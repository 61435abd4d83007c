// PCS transmit model: takes a word on every strobe and captures the frames
class tg_pcs_tx_model;
  localparam int PREAMBLE_BYTES = 8;
  localparam int END_CLEAN = 0;
  localparam int END_ERROR_TERM = 1;
  localparam int END_ERROR_IDLE = 2;
  localparam int END_BROKEN = 3;

  int port;
  int speed;
  int phase;
  bit in_frame;
  int position;
  byte unsigned frame_bytes[$];
  longint unsigned sof_cycle;
  int sof_lane;
  int gap;
  int frame_gap;
  bit saw_error;
  bit broken;
  bit preamble_ok;
  int violations;
  // Speed taken at the first frame gap from switch_at on
  int next_speed;
  longint unsigned switch_at;

  function new(int port, int speed, int phase);
    this.port = port;
    this.speed = speed;
    this.phase = phase;
    next_speed = speed;
    switch_at = '1;
    in_frame = 1'b0;
    gap = 100000;
    violations = 0;
  endfunction

  function void finish(int kind);
    $fwrite(log_fd, "tx %0d %0d %0d %0d %0d %0d %0d ", port, sof_cycle, sof_lane, frame_gap, kind,
            preamble_ok, frame_bytes.size());
    foreach (frame_bytes[i]) $fwrite(log_fd, "%02x", frame_bytes[i]);
    $fwrite(log_fd, "\n");
    frame_bytes.delete();
    in_frame = 1'b0;
    gap = 0;
  endfunction

  function void violation(longint unsigned cycle, int lane, logic [7:0] value, logic control);
    violations++;
    if (violations <= 20) begin
      $fdisplay(log_fd, "txviol %0d %0d %0d %02x %0d", port, cycle, lane, value, control);
    end
  endfunction

  // Strobe of a cycle, after a pending speed change that falls due at a frame gap
  function bit strobe(longint unsigned cycle);
    if (!in_frame && cycle >= switch_at) begin
      speed = next_speed;
      switch_at = '1;
      $fdisplay(log_fd, "pcsspeed %0d tx %0d %0d", port, cycle, speed);
    end
    return pattern_valid(cycle, speed, phase);
  endfunction

  function void abort(longint unsigned cycle);
    if (in_frame) finish(END_BROKEN);
  endfunction

  function void take(longint unsigned cycle, logic [DATA_W-1:0] data, logic [LANES-1:0] control);
    logic [7:0] value;
    if (in_frame || control != '1 || data != {LANES{XGMII_IDLE}}) last_activity = cycle;
    for (int lane = 0; lane < LANES; lane++) begin
      value = data[8*lane+:8];
      if (!in_frame) begin
        if (control[lane] && value == XGMII_START) begin
          if (lane != 0 && lane != 8) violation(cycle, lane, value, control[lane]);
          in_frame = 1'b1;
          position = 1;
          sof_cycle = cycle;
          sof_lane = lane;
          frame_gap = gap;
          saw_error = 1'b0;
          broken = 1'b0;
          preamble_ok = 1'b1;
        end else begin
          if (!(control[lane] && value == XGMII_IDLE)) violation(cycle, lane, value, control[lane]);
          gap++;
        end
      end else if (position < PREAMBLE_BYTES) begin
        if (control[lane] || value != (position == PREAMBLE_BYTES - 1 ? XGMII_SFD : XGMII_PREAMBLE))
          preamble_ok = 1'b0;
        position++;
      end else if (!control[lane]) begin
        frame_bytes.push_back(value);
      end else if (value == XGMII_TERM) begin
        finish(saw_error ? END_ERROR_TERM : (broken ? END_BROKEN : END_CLEAN));
        gap = 1;
      end else if (value == XGMII_ERROR) begin
        saw_error = 1'b1;
      end else if (value == XGMII_IDLE) begin
        // An idle ends the frame: after /E/ that is a stomp, otherwise the frame was cut
        if (!saw_error) violation(cycle, lane, value, control[lane]);
        finish(saw_error ? END_ERROR_IDLE : END_BROKEN);
        gap = 1;
      end else begin
        broken = 1'b1;
        violation(cycle, lane, value, control[lane]);
      end
    end
  endfunction
endclass
