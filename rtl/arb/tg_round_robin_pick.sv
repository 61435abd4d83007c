// Round-robin pick of the first request at or above the pointer, wrapping
module tg_round_robin_pick #(
    parameter  int unsigned WIDTH   = 33,
    localparam int unsigned INDEX_W = (WIDTH > 1) ? $clog2(WIDTH) : 1
) (
    input  logic [  WIDTH-1:0] request,
    input  logic [INDEX_W-1:0] pointer,
    output logic [  WIDTH-1:0] grant,
    output logic [INDEX_W-1:0] grant_index
);

  logic [WIDTH-1:0] request_upper;
  logic [WIDTH-1:0] request_choice;
  logic seen;

  always_comb begin
    // Requests at or above pointer
    for (int k = 0; k < WIDTH; k++) begin
      request_upper[k] = request[k] && (INDEX_W'(k) >= pointer);
    end
    request_choice = (|request_upper) ? request_upper : request;

    // Lowest remaining request
    seen = 1'b0;
    for (int k = 0; k < WIDTH; k++) begin
      grant[k] = request_choice[k] && !seen;
      seen = seen || request_choice[k];
    end

    grant_index = '0;
    for (int k = 0; k < WIDTH; k++) begin
      if (grant[k]) begin
        grant_index = grant_index | INDEX_W'(k);
      end
    end
  end

endmodule
