// Internal formats of the ingress buffer manager

package tg_ibm_pkg;
  import tg_pkg::*;

  // One VOQ per egress (the CPU included), then the multicast queue
  localparam int unsigned NUM_QUEUES = NUM_XPORTS + 1;
  localparam int unsigned MC_QUEUE = NUM_XPORTS;
  localparam int unsigned QUEUE_W = $clog2(NUM_QUEUES);

  // A frame is referenced by the writer, at most two queues and four streams
  localparam int unsigned REF_W = 3;

  localparam int unsigned HOLD_DEPTH = 8;
  localparam int unsigned PREFETCH_DEPTH = 4;

  // Pages a frame of the largest MTU needs, plus headroom for the compare
  localparam int unsigned NEED_W = 8;

  // Queue a decided frame
  typedef struct packed {
    logic valid;
    logic [PAGE_W-1:0] frame;
    logic mc_class;
    logic cpu;
    logic voq;
    logic [PORT_W-1:0] voq_port;
    logic mc;
    logic [NUM_XPORTS-1:0] mc_map;
  } tg_ibm_enqueue_t;

  // Start a read stream
  typedef struct packed {
    logic valid;
    logic [STREAM_W-1:0] stream;
    logic [PAGE_W-1:0] frame;
    logic [NUM_XPORTS-1:0] port_map;
    logic cut;
    logic empty;
    logic voq;
    logic [PORT_W-1:0] port;
    logic rate_fast;
  } tg_ibm_start_t;

  // Continue a read stream with the next head of its VOQ
  typedef struct packed {
    logic valid;
    logic [STREAM_W-1:0] stream;
    logic [PAGE_W-1:0] frame;
    logic cut;
    logic mc;
    logic [NUM_XPORTS-1:0] port_map;
  } tg_ibm_chain_t;

  // A stream takes a chained copy only while it has read fewer words than
  // this since its grant, which bounds how long it holds its egress
  localparam int unsigned CHAIN_WORDS = 64;

  // A frame-indexed event (start, page added, writer done, stream done)
  typedef struct packed {
    logic valid;
    logic [PAGE_W-1:0] frame;
  } tg_ibm_frame_event_t;

  // Per-frame facts that every queue head reads, kept in flops
  typedef struct packed {
    tg_speed_e speed;
    logic cut_ok;
  } tg_ibm_frame_meta_t;

  // Per-frame facts read only when a stream starts, kept in RAM
  typedef struct packed {
    tg_speed_e speed;
    logic [WORD_CNT_W-1:0] mtu_words;
    logic [CYCLE_W-1:0] sof_cycle;
    logic [NUM_XPORTS-1:0] untag_map;
    tg_cpu_reason_e cpu_reason;
    logic [VID_W-1:0] vid;
  } tg_ibm_frame_info_t;

  // Prefill of a read stream, in sixteenths of a frame of the ingress MTU,
  // by ingress and egress speed, plus a few words for the read jitter
  localparam int unsigned PREFILL_FAST_TO_FAST = 12;
  localparam int unsigned PREFILL_FAST_TO_SLOW = 10;
  localparam int unsigned PREFILL_SLOW_TO_FAST = 7;
  localparam int unsigned PREFILL_SLOW_TO_SLOW = 1;
  // A stream granted at 10G whose egress went to 25G, beside two other streams.
  // The 25G ingress row is in sixty-fourths, since sixteenths would ask for more
  // than the egress FIFO can hold at MTU 9,216.
  localparam int unsigned PREFILL_FAST_RAISED = 53;
  localparam int unsigned PREFILL_SLOW_RAISED = 10;
  localparam int unsigned PREFILL_SLACK_WORDS = 8;

  // Per-frame write state, where words and last page follow every committed word
  typedef struct packed {
    logic complete;
    logic bad;
    logic [NBYTES_W-1:0] nbytes;
    logic [WORD_CNT_W-1:0] words;
    logic [PAGE_CNT_W-1:0] pages;
    logic [PAGE_W-1:0] last;
    logic partial;
    logic [PAGE_W-1:0] free_start;
  } tg_ibm_frame_state_t;

endpackage
