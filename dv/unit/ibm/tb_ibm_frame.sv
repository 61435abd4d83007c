// One frame as driven into the buffer manager, with what the model expects of it
class tb_ibm_frame;
  int id;
  int len;
  bit bad;
  bit speed25;
  // Ends with an empty end beat, as a lane-8 frame whose /T/ is in lane 0
  bit empty_end;
  bit cut_through;
  int mtu;

  // Forwarding results
  logic [tg_pkg::NUM_XPORTS-1:0] early_map;
  logic [tg_pkg::NUM_XPORTS-1:0] final_map;
  bit has_early;
  // Received inside the no-fast-path window after a speed rise
  bit rise_hold;
  bit drop;
  bit mc_class;
  tg_pkg::tg_fwd_t early_fwd;
  tg_pkg::tg_fwd_t final_fwd;

  // Driven beats and the cycle each was driven
  tg_pkg::tg_beat_t beats[$];
  int beat_cycle[$];
  int header_cycle;
  int eop_cycle;
  int final_cycle;
  logic [tg_pkg::CYCLE_W-1:0] sof_cycle;

  // Outcome
  bit admitted;
  logic [tg_pkg::NUM_XPORTS-1:0] launched;
  int launch_cycle;
  bit cpu_limit_drop;
  bit reset_hit;
  int flush_cycle;
  logic [tg_pkg::NUM_XPORTS-1:0] delivered;

  function new(int frame_id);
    id = frame_id;
    launched = '0;
    delivered = '0;
    has_early = 1'b0;
    cpu_limit_drop = 1'b0;
    reset_hit = 1'b0;
    eop_cycle = -1;
    final_cycle = -1;
    flush_cycle = -1;
    launch_cycle = -1;
    empty_end = 1'b0;
  endfunction

  // Copies that go through the buffer
  function logic [tg_pkg::NUM_XPORTS-1:0] queued_map();
    return drop ? '0 : (final_map & ~launched);
  endfunction

  function logic [tg_pkg::NUM_XPORTS-1:0] stomp_map();
    return launched & ~(drop ? '0 : final_map);
  endfunction

  function int pages();
    return (len + 16 + 255) / 256;
  endfunction
endclass
