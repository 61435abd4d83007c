// CPU inject path from the AXI4-Stream into the CPU instance of the buffer
// manager. Each frame starts with a header beat holding the length and the
// port map, and we hold a good header with tready low until the buffer manager
// has the exact pages the frame needs. The frame then goes out as a header beat
// and data beats with the FCS appended. The header length rules, so a stream
// that ends early (by tlast, or by tkeep on the tlast beat) ends the frame as
// bad and bytes past the length are discarded up to tlast.
module tg_cpu_inject
  import tg_pkg::*;
(
    input logic clk,
    input logic rst_n,

    input tg_port_ctl_t ctl,
    input tg_time_t time_now,

    input logic [DATA_W-1:0] s_axis_tdata,
    input logic [LANES-1:0] s_axis_tkeep,
    input logic s_axis_tlast,
    input logic s_axis_tvalid,
    output logic s_axis_tready,

    output logic cpu_ibm_beat_valid,
    output tg_beat_t cpu_ibm_beat,
    output logic [CYCLE_W-1:0] cpu_ibm_sof_cycle,
    output tg_fwd_t cpu_ibm_fwd,
    input logic [PAGE_CNT_W-1:0] ibm_cpu_free_pages,
    input logic init_done,

    // Drop pulse per frame
    output logic inject_drop
);

  localparam int unsigned LEN_MIN = MTU_MIN - FCS_BYTES;
  localparam int unsigned LEN_MAX = MTU_MAX - FCS_BYTES;
  localparam int unsigned PAGE_BYTES = PAGE_WORDS * LANES;
  localparam int unsigned PAGES_NEEDED_W = 7;
  localparam int unsigned MAP_LSB = 64;
  // Cycles with tready low after each frame. They cover the FCS spill beat and
  // let the free page count take in the frame just sent.
  localparam int unsigned GAP_CYCLES = 4;
  localparam int unsigned GAP_W = 3;

  typedef enum logic [2:0] {
    ST_HEADER,
    ST_ADMIT,
    ST_DATA,
    ST_DISCARD,
    ST_GAP
  } tg_inject_state_e;

  typedef enum logic [1:0] {
    KIND_HEADER,
    KIND_DATA,
    KIND_ABORT
  } tg_stage_kind_e;

  // CRC and FCS stage entry
  typedef struct packed {
    logic valid;
    tg_stage_kind_e kind;
    logic first;
    logic last;
    logic err;
    logic [NBYTES_W-1:0] nbytes;
    logic [DATA_W-1:0] data;
  } tg_stage_t;

  tg_inject_state_e state_q;
  logic [LEN_W-1:0] remaining_q;
  logic [LEN_W-1:0] header_len;
  logic [PAGES_NEEDED_W-1:0] header_pages;
  logic [PAGES_NEEDED_W-1:0] pages_needed_q;
  logic [NUM_XPORTS-1:0] port_map_q;
  tg_hdr_t stamp_q;
  logic [CYCLE_W-1:0] sof_cycle_q;
  logic [GAP_W-1:0] gap_q;
  logic frame_open_q;
  logic first_data_q;
  logic header_good;

  logic port_open;
  logic take;
  logic admit;
  logic abort;
  logic [NBYTES_W-1:0] beat_bytes;
  logic beat_ends_frame;
  logic beat_short;

  tg_stage_t crc_stage_q;
  tg_stage_t fcs_stage_q;
  logic [31:0] crc_q;
  logic [31:0] crc_next;
  logic spill_pending_q;
  logic [31:0] spill_data_q;
  logic [NBYTES_W-1:0] spill_bytes_q;

  logic beat_valid_q;
  tg_beat_t beat_q;
  logic sop_sent_q;
  logic mc_class_q;
  tg_fwd_t fwd_q;

  assign port_open = init_done && ctl.enable && !ctl.soft_reset;

  // Header check
  assign header_len = s_axis_tdata[LEN_W-1:0];
  assign header_pages = PAGES_NEEDED_W'((32'(header_len) + FCS_BYTES + DATA_W / 8 +
                                         PAGE_BYTES - 1) >> 8);
  assign header_good = !s_axis_tlast && (32'(header_len) >= LEN_MIN) &&
      (32'(header_len) <= LEN_MAX) && (32'(header_pages) <= PAGES);

  // Acceptance
  always_comb begin
    s_axis_tready = 1'b0;
    unique case (state_q)
      ST_HEADER, ST_DATA, ST_DISCARD: s_axis_tready = rst_n && port_open;
      default: s_axis_tready = 1'b0;
    endcase
  end

  assign take = s_axis_tvalid && s_axis_tready;
  assign admit = (state_q == ST_ADMIT) && port_open &&
      (32'(ibm_cpu_free_pages) >= 32'(pages_needed_q));
  assign abort = frame_open_q && !port_open && (state_q == ST_DATA);
  assign beat_bytes = (remaining_q > LEN_W'(LANES)) ? NBYTES_W'(LANES) : NBYTES_W'(remaining_q);
  assign beat_ends_frame = remaining_q <= LEN_W'(LANES);
  assign beat_short = s_axis_tlast && (!beat_ends_frame || !s_axis_tkeep[LANE_W'(beat_bytes-1'b1)]);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      state_q <= ST_HEADER;
      remaining_q <= '0;
      pages_needed_q <= '0;
      port_map_q <= '0;
      stamp_q <= '0;
      sof_cycle_q <= '0;
      gap_q <= '0;
      frame_open_q <= 1'b0;
      first_data_q <= 1'b0;
      inject_drop <= 1'b0;
    end else begin
      inject_drop <= 1'b0;
      unique case (state_q)
        ST_HEADER: begin
          if (take) begin
            stamp_q <= '{
                fr_stamp: time_now.fr,
                tod_frac: time_now.frac,
                tod_ns: time_now.ns,
                tod_sec: time_now.sec[31:0]
            };
            sof_cycle_q <= time_now.cycle;
            remaining_q <= header_len;
            pages_needed_q <= header_pages;
            port_map_q <= s_axis_tdata[MAP_LSB+:NUM_XPORTS] & ~(NUM_XPORTS'(1) << CPU_PORT);
            if (header_good) begin
              state_q <= ST_ADMIT;
            end else begin
              inject_drop <= 1'b1;
              state_q <= s_axis_tlast ? ST_HEADER : ST_DISCARD;
            end
          end
        end
        ST_ADMIT: begin
          // A stop drops the frame waiting for room, as one cut in its data does
          if (!port_open) begin
            inject_drop <= 1'b1;
            state_q <= ST_DISCARD;
          end else if (admit) begin
            frame_open_q <= 1'b1;
            first_data_q <= 1'b1;
            state_q <= ST_DATA;
          end
        end
        ST_DATA: begin
          if (abort) begin
            frame_open_q <= 1'b0;
            inject_drop <= 1'b1;
            state_q <= ST_DISCARD;
          end else if (take) begin
            first_data_q <= 1'b0;
            remaining_q  <= remaining_q - LEN_W'(beat_bytes);
            if (beat_ends_frame || s_axis_tlast) begin
              frame_open_q <= 1'b0;
              if (beat_short) begin
                inject_drop <= 1'b1;
              end
              if (s_axis_tlast) begin
                gap_q   <= GAP_W'(GAP_CYCLES);
                state_q <= ST_GAP;
              end else begin
                state_q <= ST_DISCARD;
              end
            end
          end
        end
        ST_DISCARD: begin
          if (take && s_axis_tlast) begin
            gap_q   <= GAP_W'(GAP_CYCLES);
            state_q <= ST_GAP;
          end
        end
        ST_GAP: begin
          gap_q <= gap_q - 1'b1;
          if (gap_q == GAP_W'(1)) begin
            state_q <= ST_HEADER;
          end
        end
        default: state_q <= ST_HEADER;
      endcase
    end
  end

  // CRC stage
  tg_crc32_16 u_crc (
      .crc_in(crc_q),
      .crc_data(crc_stage_q.data),
      .crc_nbytes(crc_stage_q.nbytes),
      .crc_out(crc_next)
  );

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      crc_stage_q <= '0;
      fcs_stage_q <= '0;
      crc_q <= '1;
    end else begin
      crc_stage_q <= '0;
      if (admit) begin
        crc_stage_q.valid  <= 1'b1;
        crc_stage_q.kind   <= KIND_HEADER;
        crc_stage_q.nbytes <= NBYTES_W'(LANES);
        crc_stage_q.data   <= stamp_q;
      end else if (abort) begin
        crc_stage_q.valid <= 1'b1;
        crc_stage_q.kind <= KIND_ABORT;
        crc_stage_q.first <= first_data_q;
        crc_stage_q.last <= 1'b1;
        crc_stage_q.err <= 1'b1;
        crc_stage_q.nbytes <= NBYTES_W'(1);
        crc_stage_q.data <= '0;
      end else if (state_q == ST_DATA && take) begin
        crc_stage_q.valid <= 1'b1;
        crc_stage_q.kind <= KIND_DATA;
        crc_stage_q.first <= first_data_q;
        crc_stage_q.last <= beat_ends_frame || s_axis_tlast;
        crc_stage_q.err <= beat_short;
        crc_stage_q.nbytes <= beat_bytes;
        crc_stage_q.data <= s_axis_tdata;
      end
      fcs_stage_q <= crc_stage_q;
      if (crc_stage_q.valid) begin
        if (crc_stage_q.kind == KIND_HEADER) begin
          crc_q <= '1;
        end else begin
          crc_q <= crc_next;
        end
      end
    end
  end

  // FCS stage
  logic [DATA_W+31:0] fcs_placed;
  logic [DATA_W-1:0] keep_mask;
  logic [31:0] fcs;

  assign fcs = ~crc_q;
  assign fcs_placed = {{DATA_W{1'b0}}, fcs} << (8 * fcs_stage_q.nbytes);

  always_comb begin
    for (int lane = 0; lane < LANES; lane++) begin
      keep_mask[lane*8+:8] = (lane < 32'(fcs_stage_q.nbytes)) ? 8'hFF : 8'h00;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      beat_valid_q <= 1'b0;
      beat_q <= '0;
      spill_pending_q <= 1'b0;
      spill_data_q <= '0;
      spill_bytes_q <= '0;
    end else begin
      beat_valid_q <= 1'b0;
      spill_pending_q <= 1'b0;
      if (spill_pending_q) begin
        beat_valid_q <= 1'b1;
        beat_q <= '0;
        beat_q.eop <= 1'b1;
        beat_q.nbytes <= spill_bytes_q;
        beat_q.data <= DATA_W'(spill_data_q);
      end else if (fcs_stage_q.valid) begin
        beat_valid_q <= 1'b1;
        beat_q <= '0;
        beat_q.hdr <= fcs_stage_q.kind == KIND_HEADER;
        beat_q.sop <= fcs_stage_q.first;
        beat_q.nbytes <= fcs_stage_q.nbytes;
        beat_q.data <= fcs_stage_q.data;
        if (fcs_stage_q.last) begin
          beat_q.eop <= 1'b1;
          beat_q.err <= fcs_stage_q.err;
          if (!fcs_stage_q.err) begin
            beat_q.data <= (fcs_stage_q.data & keep_mask) | fcs_placed[DATA_W-1:0];
            if (32'(fcs_stage_q.nbytes) + FCS_BYTES <= LANES) begin
              beat_q.nbytes <= fcs_stage_q.nbytes + NBYTES_W'(FCS_BYTES);
            end else begin
              beat_q.eop <= 1'b0;
              beat_q.nbytes <= NBYTES_W'(LANES);
              spill_pending_q <= 1'b1;
              spill_data_q <= fcs_placed[DATA_W+:32];
              spill_bytes_q <= fcs_stage_q.nbytes + NBYTES_W'(FCS_BYTES) - NBYTES_W'(LANES);
            end
          end
        end
      end
    end
  end

  assign cpu_ibm_beat_valid = beat_valid_q;
  assign cpu_ibm_beat = beat_q;
  assign cpu_ibm_sof_cycle = sof_cycle_q;

  // Forwarding result, two cycles after the sop beat as for a received frame
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      sop_sent_q <= 1'b0;
      mc_class_q <= 1'b0;
      fwd_q <= '0;
    end else begin
      sop_sent_q <= beat_valid_q && beat_q.sop;
      if (beat_valid_q && beat_q.sop) begin
        mc_class_q <= beat_q.data[0];
      end
      fwd_q <= '0;
      if (sop_sent_q) begin
        fwd_q.valid <= 1'b1;
        fwd_q.final_decision <= 1'b1;
        fwd_q.mc_class <= mc_class_q;
        fwd_q.port_map <= port_map_q;
        fwd_q.cpu_reason <= CPU_REASON_INJECT;
      end
    end
  end

  assign cpu_ibm_fwd = fwd_q;

endmodule
