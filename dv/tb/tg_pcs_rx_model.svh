// PCS receive model: one port's MII byte stream at exactly the line rate
class tg_pcs_rx_model;
  localparam int PREAMBLE_BYTES = 8;
  localparam int IPG_BYTES = 12;
  localparam int DEFICIT_MAX = 7;
  // A code_error of this value ends the frame after its data with the /S/ of the next frame
  // of the queue instead of /T/, so the data must end just before lane 0 or 8
  localparam int START_INSIDE = -2;
  // A code_error of this value ends the frame with /T/ as usual and starts the next frame of
  // the queue in the first lane 0 or 8 after it, whatever the gap rule or its cycle says
  localparam int CLOSE_FOLLOW = -3;
  // A code_error of CONTROL_END - c or below ends the frame after its data with the control
  // character c in place of /T/, and starts the next frame of the queue as CLOSE_FOLLOW does
  localparam int CONTROL_END = -256;

  int port;
  int speed;
  int phase;
  tg_tb_frame queue[$];
  tg_tb_frame current;
  int position;
  int gap;
  int deficit;
  // The frame that just ended asks for the next one to start in the next lane
  bit start_next;
  // Speed taken at the first frame gap from switch_at on
  int next_speed;
  longint unsigned switch_at;

  function new(int port, int speed, int phase);
    this.port = port;
    this.speed = speed;
    this.phase = phase;
    next_speed = speed;
    switch_at = '1;
    current = null;
    gap = 1000;
    deficit = 0;
    start_next = 1'b0;
  endfunction

  function bit busy();
    return current != null || queue.size() != 0;
  endfunction

  function bit start_here(longint unsigned cycle, int lane);
    tg_tb_frame head;
    if (queue.size() == 0) return 1'b0;
    head = queue[0];
    if (!head.due(cycle)) return 1'b0;
    if (head.lane >= 0 && head.lane != lane) return 1'b0;
    // A frame that ends in this word leaves the pattern change to the next word
    if (cycle >= switch_at) return 1'b0;
    return gap >= IPG_BYTES - DEFICIT_MAX + deficit;
  endfunction

  // Wire byte at the current position: /S/, preamble, SFD, data, /T/
  function void wire_byte(output logic [7:0] value, output logic control);
    int index;
    index   = position - PREAMBLE_BYTES;
    control = 1'b0;
    if (position == 0) begin
      value   = XGMII_START;
      control = 1'b1;
    end else if (position < PREAMBLE_BYTES - 1) begin
      value = XGMII_PREAMBLE;
    end else if (position == PREAMBLE_BYTES - 1) begin
      value = XGMII_SFD;
    end else if (index < current.data.size()) begin
      if (index == current.code_error) begin
        value   = XGMII_ERROR;
        control = 1'b1;
      end else begin
        value = current.data[index];
      end
    end else if (current.code_error <= CONTROL_END) begin
      value   = 8'(CONTROL_END - current.code_error);
      control = 1'b1;
    end else begin
      value   = XGMII_TERM;
      control = 1'b1;
    end
  endfunction

  function bit step(longint unsigned cycle, output logic [DATA_W-1:0] data,
                    output logic [LANES-1:0] control);
    logic [7:0] value;
    logic flag;
    data = '0;
    control = '1;
    for (int lane = 0; lane < LANES; lane++) begin
      data[8*lane+:8] = XGMII_IDLE;
    end
    if (current == null && cycle >= switch_at) begin
      speed = next_speed;
      switch_at = '1;
      $fdisplay(log_fd, "pcsspeed %0d rx %0d %0d", port, cycle, speed);
    end
    if (!pattern_valid(cycle, speed, phase)) return 1'b0;

    for (int lane = 0; lane < LANES; lane++) begin
      if (current == null && start_next && queue.size() != 0 && (lane == 0 || lane == 8)) begin
        current    = queue.pop_front();
        position   = 0;
        start_next = 1'b0;
        $fdisplay(log_fd, "rx %0d %0d %0d %0d", current.id, port, cycle, lane);
      end else if (current == null && (lane == 0 || lane == 8) && start_here(cycle, lane)) begin
        current  = queue.pop_front();
        position = 0;
        deficit  = deficit + IPG_BYTES - gap;
        if (deficit < 0) deficit = 0;
        $fdisplay(log_fd, "rx %0d %0d %0d %0d", current.id, port, cycle, lane);
      end
      if (current != null) begin
        wire_byte(value, flag);
        data[8*lane+:8] = value;
        control[lane]   = flag;
        position++;
        if (current.code_error == START_INSIDE
            && position == PREAMBLE_BYTES + current.data.size()) begin
          $fdisplay(log_fd, "rxend %0d %0d", current.id, cycle);
          current    = null;
          start_next = 1'b1;
          gap        = 0;
        end else if (position == PREAMBLE_BYTES + current.data.size() + 1) begin
          $fdisplay(log_fd, "rxend %0d %0d", current.id, cycle);
          start_next = current.code_error == CLOSE_FOLLOW || current.code_error <= CONTROL_END;
          current = null;
          gap = 1;
        end
      end else begin
        gap++;
      end
    end
    return 1'b1;
  endfunction
endclass
