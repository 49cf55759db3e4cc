// Translation unit skid buffer

module bbl_mesi_tu_skid #(
    parameter WIDTH  = 8,
    parameter BYPASS = 0
) (
    input  wire             clk,
    input  wire             rst,
    input  wire             admit,
    input  wire             s_valid,
    output wire             s_ready,
    input  wire [WIDTH-1:0] s_data,
    output wire             m_valid,
    input  wire             m_ready,
    output wire [WIDTH-1:0] m_data,
    output wire             spare_valid,
    output wire [WIDTH-1:0] spare_data,
    output wire             empty
);

  reg              ready_reg;
  reg              head_valid_reg;
  reg  [WIDTH-1:0] head_reg;
  reg              spare_valid_reg;
  reg  [WIDTH-1:0] spare_reg;
  wire             take;
  wire             pass;
  wire             arrive;
  wire             leave;
  wire             head_valid_next;
  wire             spare_valid_next;

  assign take = s_valid && ready_reg;

  // Hand an item straight on when none is stored
  generate
    if (BYPASS != 0) begin : bypass_gen
      assign pass    = take && !head_valid_reg && m_ready;
      assign m_valid = head_valid_reg || take;
      assign m_data  = head_valid_reg ? head_reg : s_data;
    end else begin : stored_gen
      assign pass    = 1'b0;
      assign m_valid = head_valid_reg;
      assign m_data  = head_reg;
    end
  endgenerate

  assign arrive = take && !pass;
  assign leave = head_valid_reg && m_ready;

  // Fill the head from the spare entry first
  assign head_valid_next = spare_valid_reg || arrive || (head_valid_reg && !leave);
  assign spare_valid_next = spare_valid_reg ? !leave : (arrive && head_valid_reg && !leave);

  // Raise the ready only while the spare entry will be free, so that an item
  // taken in the next cycle always finds a place
  always @(posedge clk) begin
    if (rst) begin
      ready_reg       <= 1'b0;
      head_valid_reg  <= 1'b0;
      spare_valid_reg <= 1'b0;
    end else begin
      ready_reg       <= admit && !spare_valid_next;
      head_valid_reg  <= head_valid_next;
      spare_valid_reg <= spare_valid_next;
    end
  end

  always @(posedge clk) begin
    if (spare_valid_reg && leave) begin
      head_reg <= spare_reg;
    end else if (arrive && (!head_valid_reg || leave)) begin
      head_reg <= s_data;
    end
    if (arrive && head_valid_reg && !leave) begin
      spare_reg <= s_data;
    end
  end

  assign s_ready     = ready_reg;
  assign spare_valid = spare_valid_reg;
  assign spare_data  = spare_reg;
  assign empty       = !head_valid_reg;

endmodule
