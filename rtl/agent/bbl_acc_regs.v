// Accelerator cache registers

`include "bbl_defs.vh"

module bbl_acc_regs #(
    parameter PRED_EN = 1
) (
    input  wire        clk,
    input  wire        rst,
    input  wire        s_apb_psel,
    input  wire        s_apb_penable,
    input  wire        s_apb_pwrite,
    input  wire [ 3:0] s_apb_paddr,
    /* verilator lint_off UNUSEDSIGNAL */
    // CONFIG holds 16 bits and CTRL 10, the upper bytes read as zero
    input  wire [31:0] s_apb_pwdata,
    input  wire [ 3:0] s_apb_pstrb,
    /* verilator lint_on UNUSEDSIGNAL */
    output wire [31:0] s_apb_prdata,
    output wire        s_apb_pready,
    output wire        s_apb_pslverr,
    input  wire        status_idle,
    input  wire        status_sweep,
    input  wire        flush_busy,
    input  wire        write_error,
    output wire [15:0] config_word,
    output wire [ 7:0] retry_limit,
    output wire        flush_start
);

  localparam CONFIG_W = 16;
  localparam TYPE_W = `BBL_ACFG_R_TYPE_MSB - `BBL_ACFG_R_TYPE_LSB + 1;
  localparam CID_W = `BBL_ACFG_R_CID_MSB - `BBL_ACFG_R_CID_LSB + 1;
  localparam [31:0] CTRL_RESET = {24'd0, `BBL_ACC_RETRY_RESET};

  // Stored fields of CONFIG without the prediction fields
  reg                 r_en_reg;
  reg  [  TYPE_W-1:0] r_type_reg;
  reg                 w_en_reg;
  reg  [  TYPE_W-1:0] w_type_reg;
  wire                r_op;
  wire [   CID_W-1:0] r_cid;
  wire                w_op;
  wire [   CID_W-1:0] w_cid;
  reg  [CONFIG_W-1:0] config_next;
  wire [        31:0] build_word;
  reg  [         7:0] retry_reg;
  reg  [         7:0] retry_next;
  reg                 ready_reg;
  reg                 write_error_reg;
  reg  [        31:0] read_data;
  reg                 read_error;
  reg  [        31:0] prdata_reg;
  reg                 pslverr_reg;

  wire                access;
  wire                write;
  wire                hit_config;
  wire                hit_ctrl;
  wire                hit_status;
  wire                hit_build;
  wire                clear_error;

  assign s_apb_pready = ready_reg && !rst;
  assign access = s_apb_psel && s_apb_penable && s_apb_pready;
  assign write = access && s_apb_pwrite;
  assign hit_config = (s_apb_paddr == `BBL_ACC_REG_CONFIG);
  assign hit_ctrl = (s_apb_paddr == `BBL_ACC_REG_CTRL);
  assign hit_status = (s_apb_paddr == `BBL_ACC_REG_STATUS);
  assign hit_build = (s_apb_paddr == `BBL_ACC_REG_BUILD);
  assign config_word[`BBL_ACFG_R_EN_BIT] = r_en_reg;
  assign config_word[`BBL_ACFG_R_OP_BIT] = r_op;
  assign config_word[`BBL_ACFG_R_TYPE_MSB:`BBL_ACFG_R_TYPE_LSB] = r_type_reg;
  assign config_word[`BBL_ACFG_R_CID_MSB:`BBL_ACFG_R_CID_LSB] = r_cid;
  assign config_word[`BBL_ACFG_W_EN_BIT] = w_en_reg;
  assign config_word[`BBL_ACFG_W_OP_BIT] = w_op;
  assign config_word[`BBL_ACFG_W_TYPE_MSB:`BBL_ACFG_W_TYPE_LSB] = w_type_reg;
  assign config_word[`BBL_ACFG_W_CID_MSB:`BBL_ACFG_W_CID_LSB] = w_cid;
  assign retry_limit = retry_reg;
  assign flush_start  = write && hit_ctrl && s_apb_pstrb[1] &&
                        s_apb_pwdata[`BBL_ACC_CTRL_FLUSH_BIT] && !flush_busy;
  assign clear_error  = write && hit_ctrl && s_apb_pstrb[1] &&
                        s_apb_pwdata[`BBL_ACC_CTRL_CLEAR_ERROR_BIT];

  // Apply byte strobes
  always @* begin
    config_next = config_word;
    retry_next  = retry_reg;
    if (write && hit_config) begin
      if (s_apb_pstrb[0]) begin
        config_next[7:0] = s_apb_pwdata[7:0];
      end
      if (s_apb_pstrb[1]) begin
        config_next[15:8] = s_apb_pwdata[15:8];
      end
    end
    if (write && hit_ctrl && s_apb_pstrb[0]) begin
      retry_next = s_apb_pwdata[7:0];
    end
  end

  // Read mux and error
  always @* begin
    read_data  = 32'd0;
    read_error = 1'b0;
    if (hit_config) begin
      read_data = {16'd0, config_word};
    end else if (hit_ctrl) begin
      read_data = {23'd0, flush_busy, retry_reg};
    end else if (hit_status) begin
      read_data = {29'd0, write_error_reg, status_sweep, status_idle};
    end else if (hit_build) begin
      read_data = build_word;
    end else begin
      read_error = 1'b1;
    end
  end

  // Register the answer in every cycle of a transfer before its last. APB
  // holds the address from the setup phase on, so the last cycle finds it
  // ready, read one cycle before the transfer ends.
  always @(posedge clk) begin
    if (rst) begin
      prdata_reg  <= 32'd0;
      pslverr_reg <= 1'b0;
    end else if (s_apb_psel && !access) begin
      prdata_reg  <= read_data;
      pslverr_reg <= read_error;
    end else begin
      prdata_reg  <= 32'd0;
      pslverr_reg <= 1'b0;
    end
  end

  assign s_apb_prdata  = prdata_reg;
  assign s_apb_pslverr = pslverr_reg;

  always @(posedge clk) begin
    if (rst) begin
      ready_reg  <= 1'b0;
      r_en_reg   <= 1'b0;
      r_type_reg <= {TYPE_W{1'b0}};
      w_en_reg   <= 1'b0;
      w_type_reg <= {TYPE_W{1'b0}};
      retry_reg  <= CTRL_RESET[7:0];
    end else begin
      ready_reg  <= 1'b1;
      r_en_reg   <= config_next[`BBL_ACFG_R_EN_BIT];
      r_type_reg <= config_next[`BBL_ACFG_R_TYPE_MSB:`BBL_ACFG_R_TYPE_LSB];
      w_en_reg   <= config_next[`BBL_ACFG_W_EN_BIT];
      w_type_reg <= config_next[`BBL_ACFG_W_TYPE_MSB:`BBL_ACFG_W_TYPE_LSB];
      retry_reg  <= retry_next;
    end
  end

  // Report the build: no home atomics here, and the cache is always present
  assign build_word[`BBL_BUILD_AMO_BIT] = 1'b0;
  assign build_word[`BBL_BUILD_ACC_BIT] = 1'b1;
  assign build_word[`BBL_BUILD_PRED_BIT] = (PRED_EN != 0);
  assign build_word[`BBL_BUILD_MINOR_LSB-1:`BBL_BUILD_PRED_BIT+1] = 5'd0;
  assign build_word[`BBL_BUILD_MINOR_MSB:`BBL_BUILD_MINOR_LSB] = `BBL_RELEASE_MINOR;
  assign build_word[`BBL_BUILD_MAJOR_MSB:`BBL_BUILD_MAJOR_LSB] = `BBL_RELEASE_MAJOR;
  assign build_word[31:`BBL_BUILD_MAJOR_MSB+1] = 8'd0;

  // Keep the prediction fields only where prediction is built
  generate
    if (PRED_EN != 0) begin : predict_gen
      reg             r_op_reg;
      reg [CID_W-1:0] r_cid_reg;
      reg             w_op_reg;
      reg [CID_W-1:0] w_cid_reg;

      always @(posedge clk) begin
        if (rst) begin
          r_op_reg  <= 1'b0;
          r_cid_reg <= {CID_W{1'b0}};
          w_op_reg  <= 1'b0;
          w_cid_reg <= {CID_W{1'b0}};
        end else begin
          r_op_reg  <= config_next[`BBL_ACFG_R_OP_BIT];
          r_cid_reg <= config_next[`BBL_ACFG_R_CID_MSB:`BBL_ACFG_R_CID_LSB];
          w_op_reg  <= config_next[`BBL_ACFG_W_OP_BIT];
          w_cid_reg <= config_next[`BBL_ACFG_W_CID_MSB:`BBL_ACFG_W_CID_LSB];
        end
      end

      assign r_op  = r_op_reg;
      assign r_cid = r_cid_reg;
      assign w_op  = w_op_reg;
      assign w_cid = w_cid_reg;
    end else begin : no_predict_gen
      /* verilator lint_off UNUSEDSIGNAL */
      // Writes to the prediction fields are dropped
      wire predict_unused;
      /* verilator lint_on UNUSEDSIGNAL */

      assign predict_unused = ^{
        config_next[`BBL_ACFG_R_OP_BIT],
        config_next[`BBL_ACFG_R_CID_MSB:`BBL_ACFG_R_CID_LSB],
        config_next[`BBL_ACFG_W_OP_BIT],
        config_next[`BBL_ACFG_W_CID_MSB:`BBL_ACFG_W_CID_LSB]
      };
      assign r_op = 1'b0;
      assign r_cid = {CID_W{1'b0}};
      assign w_op = 1'b0;
      assign w_cid = {CID_W{1'b0}};
    end
  endgenerate

  // A new error in the cycle of the clearing write stays set
  always @(posedge clk) begin
    if (rst) begin
      write_error_reg <= 1'b0;
    end else begin
      write_error_reg <= write_error || (write_error_reg && !clear_error);
    end
  end

endmodule
