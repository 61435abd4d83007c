// 64-bit counter RAM behind the statistics accumulators. A scan walks every
// port and counter, one a cycle, and adds the accumulator to the RAM word in a
// three-stage read-modify-write. A software read of a low half takes the next
// slot as a forced flush, returns the sum it writes and latches the high half.
// No two slots in flight may name one address, so the read never misses an
// earlier write, and until the first scan pass reaches a word the accumulator
// alone holds its count.
module tg_counter_bank
  import tg_pkg::*;
#(
    parameter int unsigned ACC_W = 26
) (
    input logic clk,
    input logic rst_n,

    // Software read
    input logic read_valid,
    input logic [PORT_W-1:0] read_port,
    input logic [4:0] read_counter,
    input logic read_hi,
    output logic read_done,
    output logic [31:0] read_data,

    // Accumulator snapshot
    output logic snap_valid,
    output logic [PORT_W-1:0] snap_port,
    output logic [4:0] snap_counter,
    output logic snap_clear,
    input logic [ACC_W-1:0] snap_value_q
);

  localparam int unsigned COUNTER_FIELD_W = 5;
  localparam int unsigned ADDR_W = PORT_W + COUNTER_FIELD_W;
  localparam int unsigned RAM_DEPTH = NUM_XPORTS << COUNTER_FIELD_W;

  typedef struct packed {
    logic valid;
    logic [ADDR_W-1:0] addr;
    logic forced;
    logic write;
    logic base_zero;
  } tg_slot_t;

  logic [PORT_W-1:0] scan_port_q;
  logic [COUNTER_FIELD_W-1:0] scan_counter_q;
  logic first_pass_q;
  logic forced_pending_q;
  logic [ADDR_W-1:0] forced_addr_q;

  logic [ADDR_W-1:0] scan_addr;
  logic forced_collides;
  logic scan_collides;
  logic take_forced;
  logic take_scan;
  tg_slot_t slot_s0;
  tg_slot_t slot_s1_q;
  // The last stage no longer needs base_zero
  /* verilator lint_off UNUSEDSIGNAL */
  tg_slot_t slot_s2_q;
  /* verilator lint_on UNUSEDSIGNAL */

  logic [63:0] ram_rdata;
  logic [31:0] base_lo_s1;
  logic [32:0] sum_lo_s1;
  logic [31:0] sum_lo_s2_q;
  logic carry_s2_q;
  logic [31:0] base_hi_s2_q;
  logic [31:0] sum_hi_s2;

  logic hi_read_q;
  logic lo_done_q;
  logic [31:0] lo_data_q;
  logic [31:0] hi_latch_q;

  assign scan_addr = {scan_port_q, scan_counter_q};

  function automatic logic in_flight(input logic stage1_valid, input logic [ADDR_W-1:0] stage1_addr,
                                     input logic stage2_valid, input logic [ADDR_W-1:0] stage2_addr,
                                     input logic [ADDR_W-1:0] addr);
    return (stage1_valid && stage1_addr == addr) || (stage2_valid && stage2_addr == addr);
  endfunction

  // Slot choice
  assign forced_collides = in_flight(
      slot_s1_q.valid, slot_s1_q.addr, slot_s2_q.valid, slot_s2_q.addr, forced_addr_q
  );
  assign scan_collides = in_flight(
      slot_s1_q.valid, slot_s1_q.addr, slot_s2_q.valid, slot_s2_q.addr, scan_addr
  );
  assign take_forced = forced_pending_q && !forced_collides;
  assign take_scan = !take_forced && !scan_collides;

  // A forced read of a word the first pass has not reached yet only peeks at
  // the accumulator and neither clears it nor writes the RAM.
  always_comb begin
    slot_s0 = '0;
    if (take_forced) begin
      slot_s0.valid = 1'b1;
      slot_s0.addr = forced_addr_q;
      slot_s0.forced = 1'b1;
      slot_s0.base_zero = first_pass_q && (forced_addr_q >= scan_addr);
      slot_s0.write = !slot_s0.base_zero;
    end else if (take_scan) begin
      slot_s0.valid = 1'b1;
      slot_s0.addr = scan_addr;
      slot_s0.forced = 1'b0;
      slot_s0.base_zero = first_pass_q;
      slot_s0.write = 1'b1;
    end
  end

  assign snap_valid = slot_s0.valid;
  assign snap_port = slot_s0.addr[ADDR_W-1:COUNTER_FIELD_W];
  assign snap_counter = slot_s0.addr[COUNTER_FIELD_W-1:0];
  assign snap_clear = slot_s0.write;

  // Scan pointer and forced request
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      scan_port_q <= '0;
      scan_counter_q <= '0;
      first_pass_q <= 1'b1;
      forced_pending_q <= 1'b0;
      forced_addr_q <= '0;
    end else begin
      if (take_scan) begin
        if (32'(scan_counter_q) == NUM_COUNTERS - 1) begin
          scan_counter_q <= '0;
          if (32'(scan_port_q) == NUM_XPORTS - 1) begin
            scan_port_q  <= '0;
            first_pass_q <= 1'b0;
          end else begin
            scan_port_q <= scan_port_q + 1'b1;
          end
        end else begin
          scan_counter_q <= scan_counter_q + 1'b1;
        end
      end
      if (read_valid && !read_hi) begin
        forced_pending_q <= 1'b1;
        forced_addr_q <= {read_port, read_counter};
      end else if (take_forced) begin
        forced_pending_q <= 1'b0;
      end
    end
  end

  // Read-modify-write pipeline
  tg_ram_1r1w #(
      .WIDTH(64),
      .DEPTH(RAM_DEPTH)
  ) u_counter_ram (
      .clk(clk),
      .ram_write(slot_s2_q.valid && slot_s2_q.write),
      .ram_waddr(slot_s2_q.addr),
      .ram_wdata({sum_hi_s2, sum_lo_s2_q}),
      .ram_read(slot_s0.valid),
      .ram_raddr(slot_s0.addr),
      .ram_rdata(ram_rdata)
  );

  assign base_lo_s1 = slot_s1_q.base_zero ? '0 : ram_rdata[31:0];
  assign sum_lo_s1  = {1'b0, base_lo_s1} + {1'b0, 32'(snap_value_q)};
  assign sum_hi_s2  = base_hi_s2_q + {31'd0, carry_s2_q};

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      slot_s1_q <= '0;
      slot_s2_q <= '0;
      sum_lo_s2_q <= '0;
      carry_s2_q <= 1'b0;
      base_hi_s2_q <= '0;
    end else begin
      slot_s1_q <= slot_s0;
      slot_s2_q <= slot_s1_q;
      if (slot_s1_q.valid) begin
        sum_lo_s2_q  <= sum_lo_s1[31:0];
        carry_s2_q   <= sum_lo_s1[32];
        base_hi_s2_q <= slot_s1_q.base_zero ? '0 : ram_rdata[63:32];
      end
    end
  end

  // Software read response
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      hi_read_q  <= 1'b0;
      lo_done_q  <= 1'b0;
      lo_data_q  <= '0;
      hi_latch_q <= '0;
    end else begin
      hi_read_q <= read_valid && read_hi;
      lo_done_q <= slot_s2_q.valid && slot_s2_q.forced;
      if (slot_s2_q.valid && slot_s2_q.forced) begin
        lo_data_q  <= sum_lo_s2_q;
        hi_latch_q <= sum_hi_s2;
      end
    end
  end

  assign read_done = lo_done_q || hi_read_q;
  assign read_data = hi_read_q ? hi_latch_q : lo_data_q;

endmodule
