// Output queue of the receive MAC, two writes and one read a cycle.
// An eop beat waits at the head until its FCS verdict has arrived, one cycle
// after the beat entered the queue. The verdict is held in a register of its
// own for a cycle, which covers a read of that beat, and is then written into
// the entry, so the CRC compare that produces it ends at a plain flop.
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
  logic [INDEX_W-1:0] write_q;
  logic [INDEX_W-1:0] read_q;
  logic [COUNT_W-1:0] count_q;
  logic verdict_valid_q;
  logic [INDEX_W-1:0] verdict_index_q;
  logic verdict_err_q;

  logic [INDEX_W-1:0] write_next;
  logic read;
  logic [1:0] write_count;

  assign write_next = write_q + INDEX_W'(1);
  assign write_count = {1'b0, queue_write[0]} + {1'b0, queue_write[1]};
  assign read = (count_q != '0) && !pending_q[read_q];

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

  // Verdict flags and pointers
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pending_q <= '0;
      write_q <= '0;
      read_q <= '0;
      count_q <= '0;
    end else begin
      if (queue_patch) begin
        pending_q[queue_patch_index] <= 1'b0;
      end
      if (queue_write[0]) begin
        pending_q[write_q] <= queue_wbeat[0].eop;
      end
      if (queue_write[1]) begin
        pending_q[write_next] <= queue_wbeat[1].eop;
      end
      write_q <= write_q + INDEX_W'(write_count);
      if (read) begin
        read_q <= read_q + INDEX_W'(1);
      end
      count_q <= count_q + COUNT_W'(write_count) - COUNT_W'(read);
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
