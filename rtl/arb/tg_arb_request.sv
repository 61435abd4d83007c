// Request stage of the arbiter. Each ingress's queue heads are masked by
// what the ingress can take (a free stream and read budget) and registered.
// Every ingress also watches one of its requesting copies at a time, taken
// round-robin, until it is granted or drops its request. A watched copy that
// has waited RESERVE_AGE cycles gets the ingress's next free stream and
// budget reserved for it.
module tg_arb_request
  import tg_pkg::*;
(
    input logic clk,
    input logic rst_n,

    input tg_arb_req_t ibm_arb_req[NUM_XPORTS],
    input tg_grant_t arb_ibm_grant[NUM_XPORTS],
    input logic [NUM_XPORTS-1:0] speed_map_q,
    input logic [NUM_XPORTS-1:0] enable_map_q,
    input logic [WORD_CNT_W-1:0] cpu_room_words,

    // Ingress state
    input logic [NUM_XPORTS-1:0] ingress_one_free,
    input logic [NUM_XPORTS-1:0] ingress_two_free,
    input logic [RATE_W-1:0] ingress_rate_q[NUM_XPORTS],

    // What each ingress may take now, [ingress][egress]
    output logic [NUM_XPORTS-1:0] uc_allow[NUM_XPORTS],
    output logic [NUM_XPORTS-1:0] mc_allow[NUM_XPORTS],

    // Registered requests, [ingress][egress]
    output logic [NUM_XPORTS-1:0] req_uc_q[NUM_XPORTS],
    output logic [NUM_XPORTS-1:0] req_mc_q[NUM_XPORTS],

    // Reservations
    output logic [NUM_XPORTS-1:0] reserve_valid_q,
    output logic [NUM_XPORTS-1:0] reserve_mc_q,
    output logic [NUM_XPORTS-1:0] reserve_map_q  [NUM_XPORTS],
    output logic [NUM_XPORTS-1:0] reserve_fast,
    output logic [NUM_XPORTS-1:0] reserve_ok,
    output logic [NUM_XPORTS-1:0] reserve_ready_q,
    output logic [NUM_XPORTS-1:0] watch_valid_q,
    output logic [NUM_XPORTS-1:0] watch_start
);

  // Copies that can be reserved: unicast and multicast to each Ethernet egress
  localparam int unsigned SLOTS = 2 * NUM_PORTS;
  localparam int unsigned SLOT_W = $clog2(SLOTS);
  localparam int unsigned AGE_W = $clog2(RESERVE_AGE + 1);
  localparam logic [RATE_W:0] FAST_LIMIT = {1'b0, READ_BUDGET - RATE_25G};
  localparam logic [RATE_W:0] SLOW_LIMIT = {1'b0, READ_BUDGET - RATE_10G};

  logic [NUM_XPORTS-1:0] plain_fast_fit;
  logic [NUM_XPORTS-1:0] plain_slow_fit;
  logic [NUM_XPORTS-1:0] reserve_fits;
  logic [NUM_XPORTS-1:0] other_fast_ok;
  logic [NUM_XPORTS-1:0] other_slow_ok;
  logic [NUM_XPORTS-1:0] other_stream_ok;
  logic [NUM_XPORTS-1:0] req_uc_d[NUM_XPORTS];
  logic [NUM_XPORTS-1:0] req_mc_d[NUM_XPORTS];

  // Budget per ingress, with the reserved rate set aside for other copies.
  // The reserved stream is held only once the reserved copy fits the budget,
  // so until then CPU copies may still take it.
  always_comb begin
    for (int i = 0; i < NUM_XPORTS; i++) begin
      logic [RATE_W:0] rate_held;
      reserve_fast[i] = |(reserve_map_q[i] & speed_map_q);
      rate_held = {1'b0, ingress_rate_q[i]};
      if (reserve_valid_q[i]) begin
        rate_held = rate_held + (reserve_fast[i] ? {1'b0, RATE_25G} : {1'b0, RATE_10G});
      end
      plain_fast_fit[i] = {1'b0, ingress_rate_q[i]} <= FAST_LIMIT;
      plain_slow_fit[i] = {1'b0, ingress_rate_q[i]} <= SLOW_LIMIT;
      reserve_fits[i] = reserve_valid_q[i] &&
          (reserve_fast[i] ? plain_fast_fit[i] : plain_slow_fit[i]);
      other_stream_ok[i] = reserve_fits[i] ? ingress_two_free[i] : ingress_one_free[i];
      other_fast_ok[i] = other_stream_ok[i] && (rate_held <= FAST_LIMIT);
      other_slow_ok[i] = other_stream_ok[i] && (rate_held <= SLOW_LIMIT);
      reserve_ok[i] = reserve_fits[i] && ingress_one_free[i];
    end
  end

  // Allowed copies per ingress and egress
  always_comb begin
    for (int i = 0; i < NUM_XPORTS; i++) begin
      for (int e = 0; e < NUM_XPORTS; e++) begin
        logic speed_ok;
        speed_ok = speed_map_q[e] ? other_fast_ok[i] : other_slow_ok[i];
        if (e == CPU_PORT) begin
          uc_allow[i][e] = other_stream_ok[i];
          mc_allow[i][e] = 1'b0;
        end else if (reserve_valid_q[i] && reserve_map_q[i][e]) begin
          uc_allow[i][e] = reserve_mc_q[i] ? speed_ok : reserve_ok[i];
          mc_allow[i][e] = reserve_mc_q[i] ? reserve_ok[i] : speed_ok;
        end else begin
          uc_allow[i][e] = speed_ok;
          mc_allow[i][e] = speed_ok;
        end
      end
    end
  end

  // Request masking
  always_comb begin
    for (int i = 0; i < NUM_XPORTS; i++) begin
      req_uc_d[i] = ibm_arb_req[i].uc_req & uc_allow[i] & enable_map_q;
      req_mc_d[i] = ibm_arb_req[i].mc_req & mc_allow[i] & enable_map_q;
      if (ibm_arb_req[i].cpu_head_words > cpu_room_words) begin
        req_uc_d[i][CPU_PORT] = 1'b0;
      end
      if (!enable_map_q[i]) begin
        req_uc_d[i] = '0;
        req_mc_d[i] = '0;
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (int i = 0; i < NUM_XPORTS; i++) begin
        req_uc_q[i] <= '0;
        req_mc_q[i] <= '0;
      end
    end else begin
      req_uc_q <= req_uc_d;
      req_mc_q <= req_mc_d;
    end
  end

  // Watch and reservation per ingress. The requesting copies are registered
  // first and the round-robin pick over them runs a cycle later.
  for (genvar i = 0; i < NUM_XPORTS; i++) begin : g_ingress
    logic [NUM_PORTS-1:0] line_uc;
    logic [NUM_PORTS-1:0] line_mc;
    logic [SLOTS-1:0] slot_request;
    logic [SLOTS-1:0] slot_request_q;
    logic [SLOTS-1:0] slot_pick;
    logic [SLOT_W-1:0] slot_pick_index;
    logic [SLOT_W-1:0] slot_pointer_q;
    logic [NUM_XPORTS-1:0] pick_map;
    logic [AGE_W-1:0] watch_age_q;
    logic granted;
    logic still_wanted;
    logic watch_end;
    logic reserve_request;

    assign line_uc = ibm_arb_req[i].uc_req[NUM_PORTS-1:0] & enable_map_q[NUM_PORTS-1:0];
    assign line_mc = ibm_arb_req[i].mc_req[NUM_PORTS-1:0] & enable_map_q[NUM_PORTS-1:0];

    always_comb begin
      for (int e = 0; e < NUM_PORTS; e++) begin
        slot_request[2*e]   = line_uc[e];
        slot_request[2*e+1] = line_mc[e];
      end
    end

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        slot_request_q <= '0;
      end else begin
        slot_request_q <= slot_request;
      end
    end

    assign watch_start[i] = !watch_valid_q[i] && enable_map_q[i] && (slot_request_q != '0);

    tg_rr_pick #(
        .WIDTH(SLOTS)
    ) u_pick (
        .request(slot_request_q),
        .pointer(slot_pointer_q),
        .grant(slot_pick),
        .grant_index(slot_pick_index)
    );

    always_comb begin
      pick_map = '0;
      for (int e = 0; e < NUM_PORTS; e++) begin
        pick_map[e] = slot_pick[2*e] || slot_pick[2*e+1];
      end
    end

    // Watched copy granted, or no longer requested
    assign granted = arb_ibm_grant[i].valid && !arb_ibm_grant[i].fast &&
        (arb_ibm_grant[i].mc == reserve_mc_q[i]) &&
        ((arb_ibm_grant[i].port_map & reserve_map_q[i]) != '0);
    assign still_wanted = enable_map_q[i] &&
        ((reserve_map_q[i] & enable_map_q &
          (reserve_mc_q[i] ? ibm_arb_req[i].mc_req : ibm_arb_req[i].uc_req)) != '0);
    assign watch_end = watch_valid_q[i] && (granted || !still_wanted);

    // The reserved copy is ready once its request has been masked with the
    // reservation in force. A request masked the cycle before the reservation
    // was checked only against the plain rules, and an accept of another copy
    // in that cycle may have taken the stream or budget it needs.
    assign reserve_request = (reserve_map_q[i] &
                              (reserve_mc_q[i] ? req_mc_d[i] : req_uc_d[i])) != '0;

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        reserve_ready_q[i] <= 1'b0;
      end else begin
        reserve_ready_q[i] <= reserve_valid_q[i] && reserve_ok[i] && reserve_request && !watch_end;
      end
    end

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        watch_valid_q[i] <= 1'b0;
        reserve_valid_q[i] <= 1'b0;
        reserve_mc_q[i] <= 1'b0;
        reserve_map_q[i] <= '0;
        watch_age_q <= '0;
        slot_pointer_q <= '0;
      end else if (watch_start[i]) begin
        watch_valid_q[i] <= 1'b1;
        reserve_mc_q[i] <= slot_pick_index[0];
        reserve_map_q[i] <= pick_map;
        watch_age_q <= '0;
        slot_pointer_q <= (slot_pick_index == SLOT_W'(SLOTS - 1)) ? '0 : slot_pick_index + 1'b1;
      end else if (watch_end) begin
        watch_valid_q[i]   <= 1'b0;
        reserve_valid_q[i] <= 1'b0;
        reserve_map_q[i]   <= '0;
      end else if (watch_valid_q[i] && !reserve_valid_q[i]) begin
        if (watch_age_q == AGE_W'(RESERVE_AGE - 1)) begin
          reserve_valid_q[i] <= 1'b1;
        end
        watch_age_q <= watch_age_q + 1'b1;
      end
    end
  end

endmodule
