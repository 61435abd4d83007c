// FCS check with a running CRC-32 over the frame bytes of each word, a verdict
// on the frame's last word and a statistics event per frame. The word's CRC
// operation is registered first, so the CRC step, the residue compare and the
// verdict write start from flops.
module tg_rx_fcs_check
  import tg_pkg::*;
#(
    parameter int unsigned QUEUE_INDEX_W = 3
) (
    input logic clk,
    input logic rst_n,

    input logic dec_crc_valid,
    input logic dec_crc_last,
    input logic dec_crc_restart,
    input logic [QUEUE_INDEX_W-1:0] dec_crc_eop_index,
    input logic [DATA_W-1:0] dec_crc_data,
    input logic [NBYTES_W-1:0] dec_crc_nbytes,
    input logic dec_crc_code_err,
    input logic dec_crc_runt,
    input logic dec_crc_oversize,
    input logic [LEN_W-1:0] dec_crc_len,

    // Verdict into the output queue
    output logic fcs_patch_valid,
    output logic [QUEUE_INDEX_W-1:0] fcs_patch_index,
    output logic fcs_patch_err,

    output tg_rx_evt_t rx_stat_evt
);

  // Good-frame CRC residue
  localparam logic [31:0] CRC_RESIDUE = 32'hDEBB_20E3;
  localparam logic [31:0] CRC_INIT = 32'hFFFF_FFFF;

  logic op_valid_q;
  logic op_last_q;
  logic op_restart_q;
  logic [QUEUE_INDEX_W-1:0] op_index_q;
  logic [DATA_W-1:0] op_data_q;
  logic [NBYTES_W-1:0] op_nbytes_q;
  logic op_code_err_q;
  logic op_runt_q;
  logic op_oversize_q;
  logic [LEN_W-1:0] op_len_q;
  logic [31:0] crc_q;

  // Word operation
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      op_valid_q <= 1'b0;
      op_last_q <= 1'b0;
      op_restart_q <= 1'b0;
      op_index_q <= '0;
      op_nbytes_q <= '0;
      op_code_err_q <= 1'b0;
      op_runt_q <= 1'b0;
      op_oversize_q <= 1'b0;
      op_len_q <= '0;
    end else begin
      op_valid_q <= dec_crc_valid;
      if (dec_crc_valid) begin
        op_last_q <= dec_crc_last;
        op_restart_q <= dec_crc_restart;
        op_index_q <= dec_crc_eop_index;
        op_nbytes_q <= dec_crc_nbytes;
        op_code_err_q <= dec_crc_code_err;
        op_runt_q <= dec_crc_runt;
        op_oversize_q <= dec_crc_oversize;
        op_len_q <= dec_crc_len;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (dec_crc_valid) begin
      op_data_q <= dec_crc_data;
    end
  end

  // CRC step for every byte count. Each count is compared with the residue
  // on its own and the count then picks one bit, which keeps the 32-bit
  // compare off the end of the 17-way select.
  localparam int unsigned COUNTS = LANES + 1;

  logic [COUNTS-1:0][31:0] crc_by_count;
  logic [COUNTS-1:0] residue_match;
  logic [31:0] crc_next;
  logic fcs_bad;

  assign crc_by_count[0] = crc_q;

  for (genvar count = 1; count < COUNTS; count++) begin : g_count
    tg_crc32_16 u_crc (
        .crc_in(crc_q),
        .crc_data(op_data_q),
        .crc_nbytes(NBYTES_W'(count)),
        .crc_out(crc_by_count[count])
    );
  end

  always_comb begin
    for (int count = 0; count < COUNTS; count++) begin
      residue_match[count] = (crc_by_count[count] == CRC_RESIDUE);
    end
  end

  // A word that does not end its frame carries 16 bytes, or 8 after a
  // lane-0 start, so the running register needs only those two counts
  assign crc_next = op_nbytes_q[LANE_W] ? crc_by_count[LANES] : crc_by_count[LANES/2];

  // A word that ends one frame at a lane-0 /S/ and starts the next carries
  // both in one operation, so the new frame's CRC starts from its upper half.
  // The restart value only replaces CRC_INIT behind the last-word mux, which
  // keeps it off the path through the residue compare to the verdict.
  logic [31:0] crc_restart;
  logic [31:0] crc_first;

  tg_crc32_16 u_crc_restart (
      .crc_in(CRC_INIT),
      .crc_data({{(DATA_W / 2) {1'b0}}, op_data_q[DATA_W-1:DATA_W/2]}),
      .crc_nbytes(NBYTES_W'(LANES / 2)),
      .crc_out(crc_restart)
  );

  assign crc_first = op_restart_q ? crc_restart : CRC_INIT;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      crc_q <= CRC_INIT;
    end else if (op_valid_q) begin
      crc_q <= op_last_q ? crc_first : crc_next;
    end
  end

  assign fcs_bad = (op_nbytes_q > NBYTES_W'(LANES)) || !residue_match[op_nbytes_q];
  assign fcs_patch_valid = op_valid_q && op_last_q;
  assign fcs_patch_index = op_index_q;
  assign fcs_patch_err = op_code_err_q || op_runt_q || op_oversize_q || fcs_bad;

  // Frame event
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rx_stat_evt <= '0;
    end else begin
      rx_stat_evt.valid <= fcs_patch_valid;
      rx_stat_evt.len <= fcs_patch_valid ? op_len_q : '0;
      rx_stat_evt.code_err <= fcs_patch_valid && op_code_err_q;
      rx_stat_evt.oversize <= fcs_patch_valid && op_oversize_q;
      rx_stat_evt.runt <= fcs_patch_valid && op_runt_q;
      rx_stat_evt.fcs_err <= fcs_patch_valid && fcs_bad &&
          !(op_code_err_q || op_runt_q || op_oversize_q);
    end
  end

endmodule
