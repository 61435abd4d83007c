// CPU egress FIFO, which stores frames from the crossbar for the CPU stream.
// We keep a frame's first word free for its CPU header and write the header in
// the cycle after the end beat, when the length is known, and only then is the
// frame visible to the reader. A bad frame, one that meets a full FIFO or one
// cut by a disable or soft reset is rolled back to its header word. The
// original FCS is dropped, because an end beat of four bytes or less is not
// written and the reader trims the rest by the header's length.
module tg_cpu_extract
  import tg_pkg::*;
#(
    parameter int unsigned FIFO_WORDS = 640
) (
    input logic clk,
    input logic rst_n,

    input tg_port_ctl_t ctl,

    input tg_xout_t xbar_egress_beat,
    output logic egress_room,
    output logic egress_idle,
    output logic [WORD_CNT_W-1:0] cpu_room_words,

    // Words to the stream side
    output logic word_valid,
    output logic [DATA_W-1:0] word_data,
    input logic word_pop,
    input logic stream_idle,

    // Pulse for a frame lost to a full FIFO, which the room rule rules out
    output logic overflow_drop,
    // Pulse for a copy that arrives while the port is stopped or is cut by a stop
    output logic stop_drop
);

  localparam int unsigned ADDR_W = $clog2(FIFO_WORDS);
  localparam int unsigned USED_W = $clog2(FIFO_WORDS + 1);
  localparam int unsigned OUT_DEPTH = 4;
  localparam int unsigned OUT_COUNT_W = 3;
  // Words that can still arrive after the arbiter saw the room (the end of the
  // last frame in the two crossbar stages and our input register)
  localparam int unsigned IN_FLIGHT_MARGIN = 8;
  localparam int unsigned HDR_PORT_LSB = 8;
  localparam int unsigned HDR_VID_LSB = 16;
  localparam int unsigned HDR_LEN_LSB = 32;
  localparam int unsigned HDR_STAMP_LSB = 48;
  localparam int unsigned STAMP_W = 80;

  function automatic logic [ADDR_W-1:0] next_addr(input logic [ADDR_W-1:0] addr);
    return (32'(addr) == FIFO_WORDS - 1) ? '0 : addr + 1'b1;
  endfunction

  // Untag, cut, speed and SOF cycle mean nothing to the CPU egress
  /* verilator lint_off UNUSEDSIGNAL */
  tg_xout_t in_q;
  /* verilator lint_on UNUSEDSIGNAL */
  logic frame_active_q;
  logic [ADDR_W-1:0] slot_addr_q;
  logic [ADDR_W-1:0] write_addr_q;
  logic [USED_W-1:0] frame_words_q;
  logic [LEN_W-1:0] byte_count_q;
  tg_cpu_reason_e reason_q;
  logic [PORT_W-1:0] src_port_q;
  logic [VID_W-1:0] vid_q;
  logic [STAMP_W-1:0] stamp_q;

  logic header_write_q;
  logic [ADDR_W-1:0] header_addr_q;
  logic [DATA_W-1:0] header_word_q;
  logic [USED_W-1:0] commit_words_q;

  logic [USED_W-1:0] used_q;
  logic [USED_W-1:0] avail_q;
  logic [ADDR_W-1:0] read_addr_q;
  logic read_issue_q;

  logic [OUT_COUNT_W-1:0] out_count_q;

  logic port_stopped;
  logic in_header;
  logic in_data;
  logic data_skip;
  logic fifo_full;
  logic [LEN_W:0] frame_bytes;
  logic frame_good;
  logic rollback;
  logic overflow;
  logic reserve;
  logic data_write;
  logic read_issue;
  logic [USED_W-1:0] rollback_words;
  logic [USED_W-1:0] used_after_rollback;
  logic [DATA_W-1:0] ram_rdata;
  logic [USED_W-1:0] free_words;

  assign port_stopped = !ctl.enable || ctl.soft_reset;
  assign in_header = in_q.valid && in_q.beat.hdr;
  assign in_data = in_q.valid && !in_q.beat.hdr && frame_active_q;
  // An end beat of FCS bytes only is never stored
  assign data_skip = in_q.beat.eop && (in_q.beat.nbytes <= NBYTES_W'(FCS_BYTES));
  assign fifo_full = 32'(used_q) >= FIFO_WORDS;
  assign frame_bytes = {1'b0, byte_count_q} + {{(LEN_W + 1 - NBYTES_W) {1'b0}}, in_q.beat.nbytes};
  assign frame_good = !in_q.beat.err && (frame_bytes > (LEN_W + 1)'(FCS_BYTES)) &&
      (frame_bytes <= (LEN_W + 1)'(MTU_MAX));

  assign overflow = in_data && !port_stopped && !data_skip && fifo_full;

  // Write side decisions
  always_comb begin
    rollback = 1'b0;
    reserve = 1'b0;
    data_write = 1'b0;
    if (in_header) begin
      // Drop a frame cut by a header inside it
      rollback = frame_active_q;
      reserve  = !port_stopped;
    end else if (in_data) begin
      if (port_stopped || overflow) begin
        rollback = 1'b1;
      end else begin
        rollback   = in_q.beat.eop && !frame_good;
        data_write = !data_skip && !rollback;
      end
    end
  end

  assign rollback_words = rollback ? frame_words_q : '0;
  assign used_after_rollback = used_q - rollback_words;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      in_q <= '0;
      frame_active_q <= 1'b0;
      slot_addr_q <= '0;
      write_addr_q <= '0;
      frame_words_q <= '0;
      byte_count_q <= '0;
      reason_q <= CPU_REASON_NONE;
      src_port_q <= '0;
      vid_q <= '0;
      stamp_q <= '0;
      header_write_q <= 1'b0;
      header_addr_q <= '0;
      header_word_q <= '0;
      commit_words_q <= '0;
      overflow_drop <= 1'b0;
      stop_drop <= 1'b0;
    end else begin
      in_q <= xbar_egress_beat;
      header_write_q <= 1'b0;
      overflow_drop <= 1'b0;
      stop_drop <= (in_header || in_data) && port_stopped;

      if (in_header) begin
        frame_active_q <= 1'b0;
        if (rollback) begin
          write_addr_q <= slot_addr_q;
        end
        if (reserve) begin
          if (32'(used_after_rollback) < FIFO_WORDS) begin
            frame_active_q <= 1'b1;
            slot_addr_q <= rollback ? slot_addr_q : write_addr_q;
            write_addr_q <= next_addr(rollback ? slot_addr_q : write_addr_q);
            frame_words_q <= USED_W'(1);
            byte_count_q <= '0;
            reason_q <= in_q.cpu_reason;
            src_port_q <= in_q.src_port;
            vid_q <= in_q.vid;
            stamp_q <= in_q.beat.data[STAMP_W-1:0];
          end else begin
            overflow_drop <= 1'b1;
          end
        end
      end else if (in_data) begin
        if (rollback) begin
          frame_active_q <= 1'b0;
          write_addr_q   <= slot_addr_q;
          overflow_drop  <= overflow;
        end else begin
          if (data_write) begin
            write_addr_q  <= next_addr(write_addr_q);
            frame_words_q <= frame_words_q + 1'b1;
          end
          byte_count_q <= frame_bytes[LEN_W-1:0];
          if (in_q.beat.eop) begin
            frame_active_q <= 1'b0;
            header_write_q <= 1'b1;
            header_addr_q <= slot_addr_q;
            commit_words_q <= frame_words_q + USED_W'(data_write);
            header_word_q <= '0;
            header_word_q[3:0] <= reason_q;
            header_word_q[HDR_PORT_LSB+:6] <= 6'(src_port_q);
            header_word_q[HDR_VID_LSB+:VID_W] <= vid_q;
            header_word_q[HDR_LEN_LSB+:LEN_W] <= LEN_W'(frame_bytes - (LEN_W + 1)'(FCS_BYTES));
            header_word_q[HDR_STAMP_LSB+:STAMP_W] <= stamp_q;
          end
        end
      end
    end
  end

  // FIFO RAM
  tg_ram_1r1w #(
      .WIDTH(DATA_W),
      .DEPTH(FIFO_WORDS)
  ) u_fifo_ram (
      .clk(clk),
      .ram_write(data_write || header_write_q),
      .ram_waddr(header_write_q ? header_addr_q : write_addr_q),
      .ram_wdata(header_write_q ? header_word_q : in_q.beat.data),
      .ram_read(read_issue),
      .ram_raddr(read_addr_q),
      .ram_rdata(ram_rdata)
  );

  // Occupancy
  assign read_issue = (avail_q != '0) && (32'(out_count_q) + 32'(read_issue_q) < OUT_DEPTH);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      used_q <= '0;
      avail_q <= '0;
      read_addr_q <= '0;
      read_issue_q <= 1'b0;
    end else begin
      used_q <= used_after_rollback + USED_W'(reserve && 32'(used_after_rollback) < FIFO_WORDS) +
          USED_W'(data_write) - USED_W'(read_issue);
      if (header_write_q || read_issue) begin
        avail_q <= avail_q + (header_write_q ? commit_words_q : '0) - USED_W'(read_issue);
      end
      read_issue_q <= read_issue;
      if (read_issue) begin
        read_addr_q <= next_addr(read_addr_q);
      end
    end
  end

  // Output words
  /* verilator lint_off PINCONNECTEMPTY */
  tg_fifo_small #(
      .WIDTH(DATA_W),
      .DEPTH(OUT_DEPTH),
      .DATA_RESET(1'b0)
  ) u_out_fifo (
      .clk(clk),
      .rst_n(rst_n),
      .fifo_push(read_issue_q),
      .fifo_push_data(ram_rdata),
      .fifo_pop(word_pop && word_valid),
      .fifo_head_data(word_data),
      .fifo_count(out_count_q),
      .fifo_head_slot(),
      .fifo_tail_slot()
  );
  /* verilator lint_on PINCONNECTEMPTY */

  assign word_valid = out_count_q != '0;

  // Room to arbiter and sources
  assign free_words = USED_W'(FIFO_WORDS) - used_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      cpu_room_words <= '0;
      egress_room <= 1'b0;
      egress_idle <= 1'b0;
    end else begin
      if (32'(free_words) > IN_FLIGHT_MARGIN) begin
        cpu_room_words <= WORD_CNT_W'(32'(free_words) - IN_FLIGHT_MARGIN);
      end else begin
        cpu_room_words <= '0;
      end
      // Room for the whole frame is checked before the grant, so every beat of
      // a granted frame fits and the sources are never paced here
      egress_room <= 1'b1;
      egress_idle <= !frame_active_q && !in_q.valid && !header_write_q && (used_q == '0) &&
          (out_count_q == '0) && !read_issue_q && stream_idle;
    end
  end

endmodule
