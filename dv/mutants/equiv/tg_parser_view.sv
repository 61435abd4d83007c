// tg_parser seen through the parse fields that the forwarding decision reads
module tg_parser_view
  import tg_pkg::*;
(
    input logic clk,
    input logic rst_n,
    input logic init_done,
    input tg_speed_e port_speed,
    input logic port_learn_en,
    input logic [VID_W-1:0] port_vid,
    input logic rx_beat_valid,
    input tg_beat_t rx_beat,
    output logic parser_key_valid,
    output logic [VID_W-1:0] parser_key_vid,
    output logic [MAC_W-1:0] parser_key_da,
    output logic [MAC_W-1:0] parser_key_sa,
    output logic parser_key_learn,
    output tg_speed_e parser_speed,
    output logic parser_learn_en,
    output logic parser_done,
    output tg_parse_t parser_result,
    output logic parser_eop_valid,
    output logic parser_eop_err
);
  tg_parse_t result;
  tg_parser u_parser (
      .clk(clk),
      .rst_n(rst_n),
      .init_done(init_done),
      .port_speed(port_speed),
      .port_learn_en(port_learn_en),
      .port_vid(port_vid),
      .rx_beat_valid(rx_beat_valid),
      .rx_beat(rx_beat),
      .parser_key_valid(parser_key_valid),
      .parser_key_vid(parser_key_vid),
      .parser_key_da(parser_key_da),
      .parser_key_sa(parser_key_sa),
      .parser_key_learn(parser_key_learn),
      .parser_speed(parser_speed),
      .parser_learn_en(parser_learn_en),
      .parser_done(parser_done),
      .parser_result(result),
      .parser_eop_valid(parser_eop_valid),
      .parser_eop_err(parser_eop_err)
  );
  // Fields the decision reads
  always_comb begin
    parser_result = '0;
    parser_result.ipv4 = result.ipv4;
    parser_result.ip_dst = result.ip_dst;
    parser_result.igmp = result.igmp;
    parser_result.ptp_event = result.ptp_event;
  end
endmodule
