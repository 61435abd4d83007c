// Bound checker of one table copy
module tg_lookup_copy_chk
  import tg_pkg::*;
  import tg_lookup_pkg::*;
#(
    parameter int unsigned SA_AGE_W = 3
) (
    input logic clk,
    input logic rst_n,
    input logic init_active,
    input tg_lkp_req_t port_copy_da_req[2],
    input logic [1:0] da_hold_q,
    input logic da_serve,
    input logic da_serve_port,
    input logic [$clog2(COPY_WRITE_DEPTH):0] write_count_q,
    input logic write_apply,
    input logic engine_copy_post,
    input logic [1:0] sa_pending_q,
    input logic [SA_AGE_W-1:0] sa_age_q[2],
    input logic sa_serve
);

  // A DA lookup waits at most one cycle
  one_held_at_most :
  assert property (@(posedge clk) disable iff (!rst_n) !(da_hold_q[0] && da_hold_q[1]));

  for (genvar port = 0; port < 2; port++) begin : g_port
    held_served_next :
    assert property (@(posedge clk) disable iff (!rst_n)
        da_hold_q[port] |-> da_serve && (da_serve_port == 1'(port)));

    no_request_while_held :
    assert property (@(posedge clk) disable iff (!rst_n)
        da_hold_q[port] |-> !port_copy_da_req[port].valid);

    sa_wait_bounded :
    assert property (@(posedge clk) disable iff (!rst_n)
        sa_pending_q[port] |-> sa_age_q[port] < SA_AGE_W'(SA_WAIT_MAX));
  end

  // One RAM access a cycle
  one_access :
  assert property (@(posedge clk) disable iff (!rst_n) $onehot0(
      {da_serve, write_apply, sa_serve, init_active}
  ));

  // Row write queue
  apply_only_pending :
  assert property (@(posedge clk) disable iff (!rst_n) write_apply |-> write_count_q != '0);

  no_post_into_full :
  assert property (@(posedge clk) disable iff (!rst_n)
      engine_copy_post |-> int'(write_count_q) < int'(COPY_WRITE_DEPTH));

endmodule

bind tg_lookup_copy tg_lookup_copy_chk #(
    .SA_AGE_W(SA_AGE_W)
) u_copy_chk (
    .clk(clk),
    .rst_n(rst_n),
    .init_active(init_active),
    .port_copy_da_req(port_copy_da_req),
    .da_hold_q(da_hold_q),
    .da_serve(da_serve),
    .da_serve_port(da_serve_port),
    .write_count_q(write_count_q),
    .write_apply(write_apply),
    .engine_copy_post(engine_copy_post),
    .sa_pending_q(sa_pending_q),
    .sa_age_q(sa_age_q),
    .sa_serve(sa_serve)
);
