// Output queue of the receive MAC, two writes and one read a cycle.
// An eop beat waits at the head until its FCS verdict has arrived, one cycle
// after the beat entered the queue. The verdict is held in a register of its
// own for a cycle, which covers a read of that beat, and is then written into
// the entry, so the CRC compare that produces it ends at a plain flop.
// A short frame that ends while its header still waits behind other entries
// is withdrawn: its entries turn void and the read pointer steps over them.
module tg_rx_out_queue
  import tg_pkg::*;
#(
    parameter  int unsigned DEPTH   = 8,
    localparam int unsigned INDEX_W = $clog2(DEPTH),
    localparam int unsigned COUNT_W = $clog2(DEPTH + 1)
) (
    input logic clk,
    input logic rst_n,

    input logic [1:0] queue_write,
    input tg_beat_t [1:0] queue_wbeat,
    input logic [CYCLE_W-1:0] queue_wcycle,
    output logic [INDEX_W-1:0] queue_windex,
    output logic [COUNT_W-1:0] queue_count,

    // The frame ending in this cycle has at most two data beats
    input  logic queue_end_short,
    output logic queue_withdraw,

    input logic queue_patch,
    input logic [INDEX_W-1:0] queue_patch_index,
    input logic queue_patch_err,

    output logic rx_beat_valid,
    output tg_beat_t rx_beat,
    output logic [CYCLE_W-1:0] rx_sof_cycle
);

  tg_beat_t beat_q[DEPTH];
  logic [CYCLE_W-1:0] cycle_q[DEPTH];
  logic [DEPTH-1:0] pending_q;
  logic [DEPTH-1:0] void_q;
  logic [INDEX_W-1:0] write_q;
  logic [INDEX_W-1:0] read_q;
  logic [COUNT_W-1:0] count_q;
  logic [INDEX_W-1:0] header_index_q;
  logic header_waiting_q;
  logic verdict_valid_q;
  logic [INDEX_W-1:0] verdict_index_q;
  logic verdict_err_q;

  logic [INDEX_W-1:0] write_next;
  logic read;
  logic [1:0] write_count;
  logic header_first;
  logic header_second;

  assign write_next = write_q + INDEX_W'(1);
  assign write_count = {1'b0, queue_write[0]} + {1'b0, queue_write[1]};
  assign read = (count_q != '0) && !pending_q[read_q];
  assign header_first = queue_write[0] && queue_wbeat[0].hdr;
  assign header_second = queue_write[1] && queue_wbeat[1].hdr;

  // Free slots are loaded every cycle
  //
  // The write strobes come late from the port pins, and fanning them out to
  // every entry bit was the longest receive path. The two slots past the tail
  // are free whenever the count allows, so we load them from the count alone
  // and let the strobes move only the pointers, the count and the flags.
  logic free_first;
  logic free_second;

  assign free_first  = (count_q < COUNT_W'(DEPTH));
  assign free_second = (count_q < COUNT_W'(DEPTH - 1));

  // Entries are reset too, so the output is known while it is not valid
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (int entry = 0; entry < DEPTH; entry++) begin
        beat_q[entry]  <= '0;
        cycle_q[entry] <= '0;
      end
    end else begin
      if (free_first) begin
        beat_q[write_q]  <= queue_wbeat[0];
        cycle_q[write_q] <= queue_wcycle;
      end
      if (free_second) begin
        beat_q[write_next]  <= queue_wbeat[1];
        cycle_q[write_next] <= queue_wcycle;
      end
      if (verdict_valid_q) begin
        beat_q[verdict_index_q].err <= verdict_err_q;
      end
    end
  end

  // Verdict of the last cycle
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      verdict_valid_q <= 1'b0;
      verdict_index_q <= '0;
      verdict_err_q   <= 1'b0;
    end else begin
      verdict_valid_q <= queue_patch;
      if (queue_patch) begin
        verdict_index_q <= queue_patch_index;
        verdict_err_q   <= queue_patch_err;
      end
    end
  end

  // Withdraw
  //
  // The head is always a real beat and a header never waits for a verdict,
  // so a header that is not at the head will still be there after this
  // cycle. Its frame then holds every entry from the header to the tail,
  // and the end beats of this cycle go right behind them.
  logic header_behind;
  logic [INDEX_W-1:0] header_span;
  logic [DEPTH-1:0] header_tail;
  logic [DEPTH-1:0] void_set;

  assign header_behind = header_waiting_q && (header_index_q != read_q);
  assign queue_withdraw = queue_end_short && header_behind;
  assign header_span = write_q - header_index_q;

  always_comb begin
    for (int entry = 0; entry < DEPTH; entry++) begin
      header_tail[entry] = (INDEX_W'(entry) - header_index_q) < header_span ||
          (INDEX_W'(entry) == write_q) ||
          ((INDEX_W'(entry) == write_next) && queue_write[1] && !header_second);
    end
  end

  assign void_set = queue_withdraw ? header_tail : '0;

  // Next real entry behind the head, from the registers alone
  logic next_found;
  logic [INDEX_W-1:0] next_offset;
  logic [INDEX_W-1:0] next_index;
  logic next_is_header;

  always_comb begin
    next_found  = 1'b0;
    next_offset = '0;
    for (int offset = DEPTH - 1; offset > 0; offset--) begin
      if ((COUNT_W'(offset) < count_q) && !void_q[read_q+INDEX_W'(offset)]) begin
        next_found  = 1'b1;
        next_offset = INDEX_W'(offset);
      end
    end
  end

  assign next_index = read_q + next_offset;
  assign next_is_header = header_waiting_q && (next_index == header_index_q);

  // Read pointer and count
  //
  // The late strobes and the withdraw only pick one of four pointers: the
  // next real entry already queued, either slot written now, or the tail.
  logic [INDEX_W-1:0] read_d;
  logic [COUNT_W-1:0] count_d;

  always_comb begin
    read_d  = read_q;
    count_d = count_q + COUNT_W'(write_count);
    if (read) begin
      if (next_found && !(queue_withdraw && next_is_header)) begin
        read_d  = next_index;
        count_d = count_q + COUNT_W'(write_count) - COUNT_W'(next_offset);
      end else if (queue_write[0] && !queue_withdraw) begin
        read_d  = write_q;
        count_d = COUNT_W'(write_count);
      end else if (header_second) begin
        read_d  = write_next;
        count_d = COUNT_W'(1);
      end else begin
        read_d  = write_q + INDEX_W'(write_count);
        count_d = '0;
      end
    end
  end

  // Flags and pointers
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pending_q <= '0;
      void_q <= '0;
      write_q <= '0;
      read_q <= '0;
      count_q <= '0;
      header_index_q <= '0;
      header_waiting_q <= 1'b0;
    end else begin
      if (queue_patch) begin
        pending_q[queue_patch_index] <= 1'b0;
      end
      if (queue_write[0]) begin
        pending_q[write_q] <= queue_wbeat[0].eop;
        void_q[write_q] <= 1'b0;
      end
      if (queue_write[1]) begin
        pending_q[write_next] <= queue_wbeat[1].eop;
        void_q[write_next] <= 1'b0;
      end
      for (int entry = 0; entry < DEPTH; entry++) begin
        if (void_set[entry]) begin
          void_q[entry] <= 1'b1;
        end
      end
      write_q <= write_q + INDEX_W'(write_count);
      read_q  <= read_d;
      count_q <= count_d;
      if (header_first || header_second) begin
        header_index_q   <= header_second ? write_next : write_q;
        header_waiting_q <= 1'b1;
      end else if (queue_withdraw || (read && (read_q == header_index_q))) begin
        header_waiting_q <= 1'b0;
      end
    end
  end

  assign queue_windex  = write_q;
  assign queue_count   = count_q;
  assign rx_beat_valid = read;

  always_comb begin
    rx_beat = beat_q[read_q];
    if (verdict_valid_q && (verdict_index_q == read_q)) begin
      rx_beat.err = verdict_err_q;
    end
  end

  assign rx_sof_cycle = cycle_q[read_q];

endmodule
