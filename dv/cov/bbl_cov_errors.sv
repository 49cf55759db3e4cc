// Array error coverage

`ifdef BBL_FCOV
`include "bbl_defs.vh"

module bbl_cov_errors (
    input logic                  clk,
    input logic                  rst,
    input logic                  tag_ce,
    input logic                  tag_ue,
    input logic                  dir_ce,
    input logic                  dir_ue,
    input logic                  data_ce,
    input logic                  data_ue,
    input logic [`BBL_DIR_W-1:0] s3_dir,
    input logic                  s4_valid,
    input logic                  s4_hit,
    input logic [`BBL_DIR_W-1:0] s4_dir
);

  typedef enum logic [1:0] {
    ARRAY_TAG,
    ARRAY_DIR,
    ARRAY_DATA
  } array_t;

  covergroup cg_errors with function sample (array_t array, logic correctable, logic owned);
    cp_array: coverpoint array {
      bins tag = {ARRAY_TAG}; bins directory = {ARRAY_DIR}; bins data = {ARRAY_DATA};
    }
    cp_correctable: coverpoint correctable {bins uncorrectable = {1'b0}; bins correctable = {1'b1};}
    cp_owned: coverpoint owned {bins no_owned_words = {1'b0}; bins owned_words = {1'b1};}
    x_array_kind_owned: cross cp_array, cp_correctable, cp_owned;
  endgroup

  cg_errors       error_cov = new();

  // Align each error pulse with the directory entry of its line. A tag error
  // is flagged from a flop while its operation is in S2, and the entry reaches
  // S3 one cycle later. A directory error is flagged while its operation is in
  // S3. A data error is flagged two cycles after its read in S4.
  logic           tag_ce_delay;
  logic           tag_ue_delay;
  logic     [1:0] data_owned_delay;
  logic           s3_owned;

  assign s3_owned = (s3_dir[`BBL_DIR_OWNED_MSB:`BBL_DIR_OWNED_LSB] != '0);

  always @(posedge clk) begin
    tag_ce_delay <= tag_ce;
    tag_ue_delay <= tag_ue;
    data_owned_delay <= {
      data_owned_delay[0],
      s4_valid && s4_hit && (s4_dir[`BBL_DIR_OWNED_MSB:`BBL_DIR_OWNED_LSB] != '0)
    };
  end

  // Count nothing until the first reset, because the pulses are unknown
  // or random before it
  logic sample_rst;

  bbl_sva_reset sva_reset (
      .clk       (clk),
      .rst_in    (rst),
      .rst       (sample_rst),
      .reset_seen()
  );

  always @(posedge clk) begin
    if (!sample_rst) begin
      if (tag_ce_delay) error_cov.sample(ARRAY_TAG, 1'b1, s3_owned);
      if (tag_ue_delay) error_cov.sample(ARRAY_TAG, 1'b0, s3_owned);
      if (dir_ce) error_cov.sample(ARRAY_DIR, 1'b1, s3_owned);
      if (dir_ue) error_cov.sample(ARRAY_DIR, 1'b0, s3_owned);
      if (data_ce) error_cov.sample(ARRAY_DATA, 1'b1, data_owned_delay[1]);
      if (data_ue) error_cov.sample(ARRAY_DATA, 1'b0, data_owned_delay[1]);
    end
  end

endmodule
`endif
