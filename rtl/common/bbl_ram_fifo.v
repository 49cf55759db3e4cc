// RAM-backed FIFO

module bbl_ram_fifo #(
    parameter WIDTH      = 64,
    parameter DEPTH      = 8,
    parameter FLOP_LIMIT = 0,
    // With 0 the user holds an entry that reaches the head right after its push
    parameter BYPASS     = 1,
    parameter COUNT_W    = $clog2(DEPTH + 1)
) (
    input  wire               clk,
    input  wire               rst,
    input  wire               s_valid,
    input  wire [  WIDTH-1:0] s_data,
    output wire               s_ready,
    output wire               m_valid,
    output wire [  WIDTH-1:0] m_data,
    input  wire               m_ready,
    output wire [COUNT_W-1:0] count
);

  localparam PTR_W = (DEPTH > 1) ? $clog2(DEPTH) : 1;
  localparam integer LAST_INDEX = DEPTH - 1;
  localparam integer DEPTH_INT = DEPTH;
  localparam [PTR_W-1:0] PTR_LAST = LAST_INDEX[PTR_W-1:0];
  localparam [COUNT_W-1:0] COUNT_FULL = DEPTH_INT[COUNT_W-1:0];

  reg  [  PTR_W-1:0] wr_ptr_reg;
  reg  [  PTR_W-1:0] wr_ptr_next;
  reg  [  PTR_W-1:0] rd_ptr_reg;
  reg  [  PTR_W-1:0] rd_ptr_next;
  reg  [COUNT_W-1:0] count_reg;
  reg  [COUNT_W-1:0] count_next;
  /* verilator lint_off UNUSEDSIGNAL */
  // Without the bypass only the bound checker reads it
  reg                head_late_reg;
  /* verilator lint_on UNUSEDSIGNAL */

  wire               push;
  wire               pop;
  wire               bypass;
  wire [  WIDTH-1:0] ram_data;

  assign s_ready = (count_reg != COUNT_FULL);
  assign m_valid = (count_reg != {COUNT_W{1'b0}});
  assign count   = count_reg;

  assign push    = s_valid && s_ready;
  assign pop     = m_valid && m_ready;

  // Advance pointers
  always @* begin
    wr_ptr_next = wr_ptr_reg;
    rd_ptr_next = rd_ptr_reg;
    count_next  = count_reg;
    if (push) begin
      wr_ptr_next = (wr_ptr_reg == PTR_LAST) ? {PTR_W{1'b0}} : wr_ptr_reg + 1'b1;
    end
    if (pop) begin
      rd_ptr_next = (rd_ptr_reg == PTR_LAST) ? {PTR_W{1'b0}} : rd_ptr_reg + 1'b1;
    end
    if (push && !pop) begin
      count_next = count_reg + 1'b1;
    end else if (pop && !push) begin
      count_next = count_reg - 1'b1;
    end
  end

  always @(posedge clk) begin
    if (rst) begin
      wr_ptr_reg <= {PTR_W{1'b0}};
      rd_ptr_reg <= {PTR_W{1'b0}};
      count_reg  <= {COUNT_W{1'b0}};
    end else begin
      wr_ptr_reg <= wr_ptr_next;
      rd_ptr_reg <= rd_ptr_next;
      count_reg  <= count_next;
    end
  end

  // The RAM reads next cycle's head every cycle, because the register files
  // do not hold their output. A push that lands on that head in the same
  // cycle is not seen by the read, so it is kept in the bypass register.
  assign bypass = push && (wr_ptr_reg == rd_ptr_next);

  bbl_ram_1r1w #(
      .WIDTH     (WIDTH),
      .DEPTH     (DEPTH),
      .WMASK_W   (1),
      .FLOP_LIMIT(FLOP_LIMIT)
  ) ram (
      .clk    (clk),
      .rd_en  (1'b1),
      .rd_addr(rd_ptr_next),
      .rd_data(ram_data),
      .wr_en  (push),
      .wr_addr(wr_ptr_reg),
      .wr_data(s_data),
      .wr_mask(1'b1)
  );

  // Mark a head that the RAM output does not show yet
  always @(posedge clk) begin
    if (rst) begin
      head_late_reg <= 1'b0;
    end else begin
      head_late_reg <= bypass;
    end
  end

  // Keep the bypassed entry. The register takes s_data in every cycle, with
  // no enable, because it is read only in the cycle after a bypass.
  generate
    if (BYPASS) begin : bypass_gen
      reg [WIDTH-1:0] bypass_reg;

      always @(posedge clk) begin
        bypass_reg <= s_data;
      end

      assign m_data = head_late_reg ? bypass_reg : ram_data;
    end else begin : direct_gen
      assign m_data = ram_data;
    end
  endgenerate

endmodule
