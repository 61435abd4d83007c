// Aging sweep and dynamic flush of the unicast table. Each aging turn visits
// one unicast row or stash entry, clears the hit bits that are set, deletes
// the dynamic entries whose bit was already clear and reports each of them.
// A flush deletes every dynamic entry, visiting all rows and the stash.
module tg_engine_sweep
  import tg_pkg::*;
  import tg_lookup_pkg::*;
(
    input logic clk,
    input logic rst_n,

    input logic [31:0] global_aging_period,
    input logic init_done,

    input  logic front_sweep_grant,
    input  logic front_sweep_flush,
    output logic sweep_front_pending,
    output logic sweep_front_done,

    output tg_master_read_t sweep_master_read,
    input logic [WAYS-1:0][UC_ROW_W-1:0] master_uc_row,
    input tg_uc_entry_t master_uc_stash[STASH_ENTRIES],

    output tg_row_write_req_t sweep_write_req,
    input logic write_done,

    output tg_event_t sweep_event
);

  typedef enum logic [2:0] {
    SWEEP_IDLE,
    SWEEP_READ,
    SWEEP_DATA,
    SWEEP_WAIT,
    SWEEP_EVENT,
    SWEEP_NEXT
  } tg_sweep_state_e;

  tg_sweep_state_e state_q;
  logic sweep_age_q;
  logic [AGE_SLOT_W-1:0] sweep_slot_q;
  logic [ROW_W-1:0] sweep_row_q;
  logic [BUCKET_ENTRIES-1:0] sweep_aged_q;

  // Aging clock and the visits it owes. Ticks that arrive while the engine is
  // busy are counted, up to 15, rather than overwritten, so a long command
  // does not skip a row. Owed visits are consecutive slots from age_next_q.
  // A visit that finds 15 owed holds the timer's slot, so the sweep is only
  // delayed and the next tick owes the same slot again.
  localparam int unsigned OWED_W = 4;

  logic age_tick;
  logic [AGE_SLOT_W-1:0] age_tick_slot;
  logic age_visit;
  logic age_hold;
  logic age_add;
  logic age_take;
  logic [OWED_W-1:0] age_owed_q;
  logic [AGE_SLOT_W-1:0] age_next_q;

  assign age_visit = (age_tick_slot < AGE_SLOT_W'(AGE_SLOTS));
  assign age_hold  = age_visit && (&age_owed_q);

  tg_age_timer u_age_timer (
      .clk(clk),
      .rst_n(rst_n),
      .timer_enable(init_done),
      .timer_period(global_aging_period),
      .timer_hold(age_hold),
      .timer_tick(age_tick),
      .timer_slot(age_tick_slot)
  );

  assign age_add  = age_tick && age_visit && !(&age_owed_q);
  assign age_take = front_sweep_grant && (age_owed_q != '0);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      age_owed_q <= '0;
      age_next_q <= '0;
    end else begin
      age_owed_q <= age_owed_q + OWED_W'(age_add) - OWED_W'(age_take);
      if (age_take) begin
        age_next_q <= (age_next_q == AGE_SLOT_W'(AGE_SLOTS - 1)) ? '0 : age_next_q + AGE_SLOT_W'(1);
      end else if (age_add && (age_owed_q == '0)) begin
        age_next_q <= age_tick_slot;
      end
    end
  end

  assign sweep_front_pending = (age_owed_q != '0);

  // Position of the slot under work
  logic sweep_stash;
  logic [STASH_W-1:0] sweep_stash_slot;
  logic sweep_way;
  logic [UC_BUCKET_W-1:0] sweep_bucket;
  logic sweep_last;

  always_comb begin
    sweep_stash = sweep_slot_q >= AGE_SLOT_W'(AGE_ROWS);
    sweep_stash_slot = STASH_W'(sweep_slot_q - AGE_SLOT_W'(AGE_ROWS));
    sweep_way = sweep_slot_q >= AGE_SLOT_W'(UC_BUCKETS);
    sweep_bucket = sweep_way ? UC_BUCKET_W'(sweep_slot_q - AGE_SLOT_W'(UC_BUCKETS)) :
        sweep_slot_q[UC_BUCKET_W-1:0];
    sweep_last = (sweep_slot_q == AGE_SLOT_W'(AGE_SLOTS - 1));
  end

  // Row after aging or flushing
  logic [ROW_W-1:0] sweep_row_in;
  logic [ROW_W-1:0] sweep_row_out;
  logic [BUCKET_ENTRIES-1:0] sweep_aged;
  logic sweep_changed;

  always_comb begin
    if (sweep_stash) begin
      sweep_row_in = row_replace(1'b0, '0, '0, uc_to_gen(master_uc_stash[sweep_stash_slot]));
    end else begin
      sweep_row_in = ROW_W'(master_uc_row[sweep_way]);
    end
    sweep_row_out = sweep_row_in;
    sweep_aged = '0;
    sweep_changed = 1'b0;
    for (int slot = 0; slot < BUCKET_ENTRIES; slot++) begin
      tg_gen_entry_t entry;
      entry = row_entry(1'b0, sweep_row_in, SLOT_W'(slot));
      if (entry.valid && !entry.is_static) begin
        sweep_changed = 1'b1;
        if (sweep_age_q && entry.hit) begin
          entry.hit = 1'b0;
        end else begin
          entry.valid = 1'b0;
          sweep_aged[slot] = sweep_age_q;
        end
        sweep_row_out = row_replace(1'b0, sweep_row_out, SLOT_W'(slot), entry);
      end
    end
  end

  // Lowest aged slot of the row
  logic [SLOT_W-1:0] aged_slot;
  logic aged_last;
  // Only the key and port of an aged entry go into its event
  /* verilator lint_off UNUSEDSIGNAL */
  tg_gen_entry_t aged_entry;
  /* verilator lint_on UNUSEDSIGNAL */

  always_comb begin
    aged_slot = '0;
    for (int slot = BUCKET_ENTRIES - 1; slot >= 0; slot--) begin
      if (sweep_aged_q[slot]) begin
        aged_slot = SLOT_W'(slot);
      end
    end
    aged_last  = (sweep_aged_q & ~(BUCKET_ENTRIES'(1) << aged_slot)) == '0;
    aged_entry = row_entry(1'b0, sweep_row_q, aged_slot);
  end

  // Master reads
  always_comb begin
    sweep_master_read = '0;
    if (state_q == SWEEP_READ) begin
      sweep_master_read.read[sweep_way]   = !sweep_stash;
      sweep_master_read.bucket[sweep_way] = sweep_bucket;
    end
  end

  // Row writes
  always_comb begin
    sweep_write_req = '0;
    if ((state_q == SWEEP_DATA) && sweep_changed) begin
      sweep_write_req.valid = 1'b1;
      if (sweep_stash) begin
        sweep_write_req.write =
            stash_write(1'b0, sweep_stash_slot, row_entry(1'b0, sweep_row_out, '0));
      end else begin
        sweep_write_req.write.table_sel = TBL_UC;
        sweep_write_req.write.stash = 1'b0;
        sweep_write_req.write.way = sweep_way;
        sweep_write_req.write.addr = TBL_ADDR_W'(sweep_bucket);
        sweep_write_req.write.data = sweep_row_out;
      end
    end
  end

  // Aged events, one a cycle
  always_comb begin
    sweep_event = '0;
    if ((state_q == SWEEP_EVENT) && (sweep_aged_q != '0)) begin
      sweep_event.valid = 1'b1;
      sweep_event.kind = EVT_AGED;
      sweep_event.vid = aged_entry.vid;
      sweep_event.mac = aged_entry.key;
      sweep_event.port = aged_entry.port;
      sweep_event.old_port = aged_entry.port;
    end
  end

  assign sweep_front_done = ((state_q == SWEEP_DATA) && !sweep_changed && sweep_age_q) ||
      ((state_q == SWEEP_EVENT) && aged_last) || ((state_q == SWEEP_NEXT) && sweep_last);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      state_q <= SWEEP_IDLE;
      sweep_age_q <= 1'b0;
      sweep_slot_q <= '0;
      sweep_row_q <= '0;
      sweep_aged_q <= '0;
    end else begin
      unique case (state_q)
        SWEEP_IDLE: begin
          if (front_sweep_flush) begin
            sweep_age_q <= 1'b0;
            sweep_slot_q <= '0;
            state_q <= SWEEP_READ;
          end else if (age_take) begin
            sweep_age_q <= 1'b1;
            sweep_slot_q <= age_next_q;
            state_q <= SWEEP_READ;
          end
        end

        SWEEP_READ: begin
          state_q <= SWEEP_DATA;
        end

        SWEEP_DATA: begin
          sweep_row_q  <= sweep_row_in;
          sweep_aged_q <= sweep_aged;
          if (sweep_changed) begin
            state_q <= SWEEP_WAIT;
          end else if (sweep_age_q) begin
            state_q <= SWEEP_IDLE;
          end else begin
            state_q <= SWEEP_NEXT;
          end
        end

        SWEEP_WAIT: begin
          if (write_done && sweep_age_q) begin
            state_q <= SWEEP_EVENT;
          end else if (write_done) begin
            state_q <= SWEEP_NEXT;
          end
        end

        SWEEP_EVENT: begin
          sweep_aged_q[aged_slot] <= 1'b0;
          if (aged_last) begin
            state_q <= SWEEP_IDLE;
          end
        end

        SWEEP_NEXT: begin
          sweep_slot_q <= sweep_slot_q + AGE_SLOT_W'(1);
          if (sweep_last) begin
            state_q <= SWEEP_IDLE;
          end else begin
            state_q <= SWEEP_READ;
          end
        end

        default: begin
          state_q <= SWEEP_IDLE;
        end
      endcase
    end
  end

endmodule
