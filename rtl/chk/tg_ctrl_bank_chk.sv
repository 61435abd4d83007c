// Counter RAM pipeline checks
module tg_ctrl_bank_chk
  import tg_pkg::*;
#(
    parameter int unsigned ADDR_W = 11
) (
    input logic clk,
    input logic rst_n,
    input logic [ADDR_W-1:0] slot_s0_addr,
    input logic slot_s0_valid,
    input logic [ADDR_W-1:0] slot_s1_addr,
    input logic slot_s1_valid,
    input logic [ADDR_W-1:0] slot_s2_addr,
    input logic slot_s2_valid,
    input logic forced_pending_q,
    input logic take_forced
);

  // No shared address in flight
  assert property (@(posedge clk) disable iff (!rst_n)
      slot_s0_valid && slot_s1_valid |-> slot_s0_addr != slot_s1_addr)
  else $error("counter slot read while the same word is one stage ahead");

  assert property (@(posedge clk) disable iff (!rst_n)
      slot_s0_valid && slot_s2_valid |-> slot_s0_addr != slot_s2_addr)
  else $error("counter slot read while the same word is being written");

  // Read slot within two cycles
  assert property (@(posedge clk) disable iff (!rst_n) $rose(
      forced_pending_q
  ) |-> ##[0:2] take_forced)
  else $error("software counter read starved");

endmodule

bind tg_counter_bank tg_ctrl_bank_chk #(
    .ADDR_W(ADDR_W)
) u_bank_chk (
    .clk(clk),
    .rst_n(rst_n),
    .slot_s0_addr(slot_s0.addr),
    .slot_s0_valid(slot_s0.valid),
    .slot_s1_addr(slot_s1_q.addr),
    .slot_s1_valid(slot_s1_q.valid),
    .slot_s2_addr(slot_s2_q.addr),
    .slot_s2_valid(slot_s2_q.valid),
    .forced_pending_q(forced_pending_q),
    .take_forced(take_forced)
);
