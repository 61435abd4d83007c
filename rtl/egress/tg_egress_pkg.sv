// Formats shared by the egress FIFO, editor and framer
package tg_egress_pkg;
  import tg_pkg::*;

  // Beats and the per-frame facts that ride with them through the FIFO
  typedef struct packed {
    logic [PORT_W-1:0] src_port;
    logic untag;
    logic cut;
    tg_speed_e src_speed;
    logic [CYCLE_W-1:0] sof_cycle;
    tg_beat_t beat;
  } tg_egress_entry_t;

  // Frame notice from the editor to the framer, sent with the header beat
  typedef struct packed {
    logic cut;
    tg_speed_e src_speed;
    logic [CYCLE_W-1:0] sof_cycle;
  } tg_frame_desc_t;

  // Flop queue between the FIFO RAM and the editor
  localparam int unsigned OUT_QUEUE_DEPTH = 4;
  // Cycles from egress_room to the beat it allows reaching the FIFO
  localparam int unsigned ROOM_ROUND_TRIP = 6;

  localparam int unsigned TRAILER_BYTES = 12;
  // Untagged frames are padded to this length before the FCS
  localparam int unsigned PAD_LENGTH = 60;

  // Deficit idle count with starts on 8-byte boundaries
  localparam int unsigned GAP_TARGET = 12;
  localparam int unsigned DIC_MAX = 7;
  localparam int unsigned GAP_W = 5;
  localparam int unsigned DIC_W = 3;

endpackage
