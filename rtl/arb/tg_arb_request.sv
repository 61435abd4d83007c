// Request stage of the arbiter. Each ingress's queue heads are masked by
// what the ingress can take (a free stream and read budget) and registered.
// Every ingress also watches one of its requesting copies at a time, taken
// round-robin, until it is granted or drops its request. A watched copy that
// has waited RESERVE_AGE cycles gets the ingress's next free stream and
// budget reserved for it. A CPU copy that has waited as long can claim the
// CPU egress, one ingress at a time, and the claim holds a stream and budget
// for it while its frame fits the CPU egress FIFO.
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
    input logic [NUM_XPORTS-1:0] ingress_three_free,
    input logic [RATE_W-1:0] ingress_rate_q[NUM_XPORTS],

    // What each ingress may take now, [ingress][egress]
    output logic [NUM_XPORTS-1:0] unicast_allow  [NUM_XPORTS],
    output logic [NUM_XPORTS-1:0] multicast_allow[NUM_XPORTS],

    // Registered requests, [ingress][egress]
    output logic [NUM_XPORTS-1:0] unicast_request_q  [NUM_XPORTS],
    output logic [NUM_XPORTS-1:0] multicast_request_q[NUM_XPORTS],

    // Reservations
    output logic [NUM_XPORTS-1:0] reserve_valid_q,
    output logic [NUM_XPORTS-1:0] reserve_multicast_q,
    output logic [NUM_XPORTS-1:0] reserve_map_q[NUM_XPORTS],
    output logic [NUM_XPORTS-1:0] reserve_fast,
    output logic [NUM_XPORTS-1:0] reserve_ok,
    output logic [NUM_XPORTS-1:0] reserve_ready_q,
    output logic [NUM_XPORTS-1:0] watch_valid_q,
    output logic [NUM_XPORTS-1:0] watch_start,

    // Claim of the CPU egress
    output logic [NUM_XPORTS-1:0] cpu_aged,
    output logic [NUM_XPORTS-1:0] cpu_claim_q,
    output logic [NUM_XPORTS-1:0] cpu_claim_hold,
    output logic cpu_claim_ready_q,
    output logic cpu_claim_start
);

  // Copies that can be reserved: unicast and multicast to each Ethernet egress.
  // The slot of a copy is its egress with its class as the low bit.
  typedef enum logic {
    SLOT_UNICAST   = 1'b0,
    SLOT_MULTICAST = 1'b1
  } slot_class_e;

  localparam int unsigned SLOT_CLASSES = 2;
  localparam int unsigned SLOTS = SLOT_CLASSES * NUM_PORTS;
  localparam int unsigned SLOT_W = $clog2(SLOTS);
  localparam int unsigned AGE_W = $clog2(RESERVE_AGE + 1);
  localparam logic [RATE_W:0] FAST_LIMIT = {1'b0, READ_BUDGET - RATE_25G};
  localparam logic [RATE_W:0] SLOW_LIMIT = {1'b0, READ_BUDGET - RATE_10G};
  localparam logic [RATE_W:0] BOTH_FAST_LIMIT = {1'b0, READ_BUDGET - RATE_25G - RATE_10G};
  localparam logic [RATE_W:0] BOTH_SLOW_LIMIT = {1'b0, READ_BUDGET - RATE_10G - RATE_10G};

  logic [NUM_XPORTS-1:0] plain_fast_fit;
  logic [NUM_XPORTS-1:0] plain_slow_fit;
  logic [NUM_XPORTS-1:0] reserve_fits;
  logic [NUM_XPORTS-1:0] other_fast_ok;
  logic [NUM_XPORTS-1:0] other_slow_ok;
  logic [NUM_XPORTS-1:0] other_stream_ok;
  logic [NUM_XPORTS-1:0] unicast_request_d[NUM_XPORTS];
  logic [NUM_XPORTS-1:0] multicast_request_d[NUM_XPORTS];
  logic [NUM_XPORTS-1:0] line_granted;
  logic [NUM_XPORTS-1:0] cpu_fits;
  logic [NUM_XPORTS-1:0] cpu_fits_q;
  logic [NUM_XPORTS-1:0] cpu_granted;
  logic [NUM_XPORTS-1:0] cpu_waiting;
  logic [NUM_XPORTS-1:0] cpu_ok;
  logic cpu_claim_valid;
  logic cpu_claim_older_q;

  // Budget per ingress, with the reserved rate set aside for other copies.
  // The reserved stream is held only once the reserved copy fits the budget.
  // A claimed CPU copy holds a stream and the 10G rate while its frame fits
  // the CPU egress FIFO. Where the reservation and the claim both wait, the
  // older goes first, and one that holds its stream keeps it.
  always_comb begin
    for (int i = 0; i < NUM_XPORTS; i++) begin
      logic [RATE_W:0] rate_held;
      logic line_ahead;
      logic cpu_ahead;
      logic both_fit;
      reserve_fast[i] = |(reserve_map_q[i] & speed_map_q);
      cpu_claim_hold[i] = cpu_claim_q[i] && !cpu_granted[i] && cpu_fits_q[i];
      rate_held = {1'b0, ingress_rate_q[i]};
      if (reserve_valid_q[i]) begin
        rate_held = rate_held + (reserve_fast[i] ? {1'b0, RATE_25G} : {1'b0, RATE_10G});
      end
      if (cpu_claim_hold[i]) begin
        rate_held = rate_held + {1'b0, RATE_10G};
      end
      plain_fast_fit[i] = {1'b0, ingress_rate_q[i]} <= FAST_LIMIT;
      plain_slow_fit[i] = {1'b0, ingress_rate_q[i]} <= SLOW_LIMIT;
      reserve_fits[i] = reserve_valid_q[i] &&
          (reserve_fast[i] ? plain_fast_fit[i] : plain_slow_fit[i]);
      both_fit = {1'b0, ingress_rate_q[i]} <= (reserve_fast[i] ? BOTH_FAST_LIMIT : BOTH_SLOW_LIMIT);

      line_ahead = reserve_fits[i] && !line_granted[i] &&
          (reserve_ready_q[i] || (!cpu_claim_older_q && !cpu_claim_ready_q));
      cpu_ahead = cpu_claim_hold[i] &&
          (cpu_claim_ready_q || (cpu_claim_older_q && !reserve_ready_q[i]));
      reserve_ok[i] = reserve_fits[i] &&
          (cpu_ahead ? (both_fit && ingress_two_free[i]) : ingress_one_free[i]);
      cpu_ok[i] = cpu_claim_hold[i] &&
          (line_ahead ? (both_fit && ingress_two_free[i]) :
                        (plain_slow_fit[i] && ingress_one_free[i]));

      case ({
        reserve_fits[i], cpu_claim_hold[i]
      })
        2'b00:   other_stream_ok[i] = ingress_one_free[i];
        2'b11:   other_stream_ok[i] = ingress_three_free[i];
        default: other_stream_ok[i] = ingress_two_free[i];
      endcase
      other_fast_ok[i] = other_stream_ok[i] && (rate_held <= FAST_LIMIT);
      other_slow_ok[i] = other_stream_ok[i] && (rate_held <= SLOW_LIMIT);
    end
  end

  // CPU copy state per ingress. The claim's hold follows the room a cycle
  // late, which keeps the room compare off the accept path.
  always_comb begin
    for (int i = 0; i < NUM_XPORTS; i++) begin
      cpu_fits[i] = ibm_arb_req[i].cpu_head_words <= cpu_room_words;
      cpu_granted[i] = arb_ibm_grant[i].valid && !arb_ibm_grant[i].fast &&
          arb_ibm_grant[i].port_map[CPU_PORT];
      cpu_waiting[i] = ibm_arb_req[i].uc_req[CPU_PORT] && enable_map_q[i] && enable_map_q[CPU_PORT];
    end
  end

  // Allowed copies per ingress and egress
  always_comb begin
    for (int i = 0; i < NUM_XPORTS; i++) begin
      for (int e = 0; e < NUM_XPORTS; e++) begin
        logic speed_ok;
        speed_ok = speed_map_q[e] ? other_fast_ok[i] : other_slow_ok[i];
        if (e == CPU_PORT) begin
          unicast_allow[i][e]   = cpu_claim_q[i] ? cpu_ok[i] : other_slow_ok[i];
          multicast_allow[i][e] = 1'b0;
        end else if (reserve_valid_q[i] && reserve_map_q[i][e]) begin
          unicast_allow[i][e]   = reserve_multicast_q[i] ? speed_ok : reserve_ok[i];
          multicast_allow[i][e] = reserve_multicast_q[i] ? reserve_ok[i] : speed_ok;
        end else begin
          unicast_allow[i][e]   = speed_ok;
          multicast_allow[i][e] = speed_ok;
        end
      end
    end
  end

  // Request masking
  always_comb begin
    for (int i = 0; i < NUM_XPORTS; i++) begin
      unicast_request_d[i]   = ibm_arb_req[i].uc_req & unicast_allow[i] & enable_map_q;
      multicast_request_d[i] = ibm_arb_req[i].mc_req & multicast_allow[i] & enable_map_q;
      if (!cpu_fits[i] || (cpu_claim_valid && !cpu_claim_q[i])) begin
        unicast_request_d[i][CPU_PORT] = 1'b0;
      end
      if (!enable_map_q[i]) begin
        unicast_request_d[i]   = '0;
        multicast_request_d[i] = '0;
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (int i = 0; i < NUM_XPORTS; i++) begin
        unicast_request_q[i]   <= '0;
        multicast_request_q[i] <= '0;
      end
    end else begin
      unicast_request_q   <= unicast_request_d;
      multicast_request_q <= multicast_request_d;
    end
  end

  // Watch and reservation per ingress. The requesting copies are registered
  // first and the round-robin pick over them runs a cycle later.
  for (genvar i = 0; i < NUM_XPORTS; i++) begin : g_ingress
    logic [NUM_PORTS-1:0] line_unicast;
    logic [NUM_PORTS-1:0] line_multicast;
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

    assign line_unicast   = ibm_arb_req[i].uc_req[NUM_PORTS-1:0] & enable_map_q[NUM_PORTS-1:0];
    assign line_multicast = ibm_arb_req[i].mc_req[NUM_PORTS-1:0] & enable_map_q[NUM_PORTS-1:0];

    always_comb begin
      for (int e = 0; e < NUM_PORTS; e++) begin
        slot_request[SLOT_CLASSES*e+SLOT_UNICAST]   = line_unicast[e];
        slot_request[SLOT_CLASSES*e+SLOT_MULTICAST] = line_multicast[e];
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

    tg_round_robin_pick #(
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
        pick_map[e] = slot_pick[SLOT_CLASSES*e+SLOT_UNICAST] ||
            slot_pick[SLOT_CLASSES*e+SLOT_MULTICAST];
      end
    end

    // Watched copy granted, or no longer requested
    assign granted = arb_ibm_grant[i].valid && !arb_ibm_grant[i].fast &&
        (arb_ibm_grant[i].mc == reserve_multicast_q[i]) &&
        ((arb_ibm_grant[i].port_map & reserve_map_q[i]) != '0);
    assign still_wanted = enable_map_q[i] &&
        ((reserve_map_q[i] & enable_map_q &
          (reserve_multicast_q[i] ? ibm_arb_req[i].mc_req : ibm_arb_req[i].uc_req)) != '0);
    assign watch_end = watch_valid_q[i] && (granted || !still_wanted);
    assign line_granted[i] = granted;

    // The reserved copy is ready once its request has been masked with the
    // reservation in force. A request masked the cycle before the reservation
    // was checked only against the plain rules, and an accept of another copy
    // in that cycle may have taken the stream or budget it needs.
    assign reserve_request = (reserve_map_q[i] &
                              (reserve_multicast_q[i] ? multicast_request_d[i] : unicast_request_d[i])) != '0;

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
        reserve_multicast_q[i] <= 1'b0;
        reserve_map_q[i] <= '0;
        watch_age_q <= '0;
        slot_pointer_q <= '0;
      end else if (watch_start[i]) begin
        watch_valid_q[i] <= 1'b1;
        reserve_multicast_q[i] <= slot_class_e'(slot_pick_index[0]) == SLOT_MULTICAST;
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

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      cpu_fits_q <= '0;
    end else begin
      cpu_fits_q <= cpu_fits;
    end
  end

  // Age of each ingress's CPU copy, counted like that of a watched copy
  for (genvar i = 0; i < NUM_XPORTS; i++) begin : g_cpu_age
    logic [AGE_W-1:0] cpu_age_q;

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        cpu_age_q <= '0;
      end else if (!cpu_waiting[i] || cpu_granted[i]) begin
        cpu_age_q <= '0;
      end else if (cpu_age_q != AGE_W'(RESERVE_AGE)) begin
        cpu_age_q <= cpu_age_q + 1'b1;
      end
    end

    assign cpu_aged[i] = (cpu_age_q == AGE_W'(RESERVE_AGE)) && cpu_waiting[i] && !cpu_granted[i];
  end

  // Claim of the CPU egress, taken round-robin over the ingresses whose CPU
  // copy has aged. While it stands no other ingress asks for the CPU egress,
  // so the room that the CPU frees goes to the claimed copy.
  logic [NUM_XPORTS-1:0] claim_pick;
  logic [PORT_W-1:0] claim_pick_index;
  logic [PORT_W-1:0] claim_pointer_q;
  logic claim_end;
  logic claim_reserved;

  assign cpu_claim_valid = cpu_claim_q != '0;
  assign cpu_claim_start = !cpu_claim_valid && (cpu_aged != '0);
  assign claim_end = (cpu_claim_q & (cpu_granted | ~cpu_waiting)) != '0;
  assign claim_reserved = ((cpu_claim_valid ? cpu_claim_q : claim_pick) & reserve_valid_q) != '0;

  tg_round_robin_pick #(
      .WIDTH(NUM_XPORTS)
  ) u_claim_pick (
      .request(cpu_aged),
      .pointer(claim_pointer_q),
      .grant(claim_pick),
      .grant_index(claim_pick_index)
  );

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      cpu_claim_q <= '0;
      cpu_claim_older_q <= 1'b0;
      cpu_claim_ready_q <= 1'b0;
      claim_pointer_q <= '0;
    end else if (cpu_claim_start) begin
      cpu_claim_q <= claim_pick;
      cpu_claim_older_q <= !claim_reserved;
      cpu_claim_ready_q <= 1'b0;
      claim_pointer_q <= (claim_pick_index == PORT_W'(NUM_XPORTS - 1)) ?
          '0 : claim_pick_index + 1'b1;
    end else if (claim_end) begin
      cpu_claim_q <= '0;
      cpu_claim_older_q <= 1'b0;
      cpu_claim_ready_q <= 1'b0;
    end else if (cpu_claim_valid) begin
      // Older once no reservation of the ingress is left from before the claim
      cpu_claim_older_q <= cpu_claim_older_q || !claim_reserved;
      cpu_claim_ready_q <= ((cpu_claim_q & cpu_claim_hold) != '0) &&
          (cpu_claim_ready_q || ((cpu_claim_q & cpu_ok) != '0));
    end
  end

endmodule
