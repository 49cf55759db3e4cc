// AXI memory for the slice testbench

`include "bbl_defs.vh"

module slice_axi_mem (
    input  logic                       clk,
    input  logic                       rst,
    input  logic [  `BBL_AXI_ID_W-1:0] awid,
    input  logic [    `BBL_ADDR_W-1:0] awaddr,
    input  logic                       awvalid,
    output logic                       awready,
    input  logic [`BBL_AXI_DATA_W-1:0] wdata,
    input  logic [`BBL_AXI_USER_W-1:0] wuser,
    input  logic                       wlast,
    input  logic                       wvalid,
    output logic                       wready,
    output logic [  `BBL_AXI_ID_W-1:0] bid,
    output logic [                1:0] bresp,
    output logic                       bvalid,
    input  logic                       bready,
    input  logic [  `BBL_AXI_ID_W-1:0] arid,
    input  logic [    `BBL_ADDR_W-1:0] araddr,
    input  logic                       arvalid,
    output logic                       arready,
    output logic [  `BBL_AXI_ID_W-1:0] rid,
    output logic [`BBL_AXI_DATA_W-1:0] rdata,
    output logic [                1:0] rresp,
    output logic [`BBL_AXI_USER_W-1:0] ruser,
    output logic                       rlast,
    output logic                       rvalid,
    input  logic                       rready
);

  typedef struct {
    logic [`BBL_AXI_ID_W-1:0]    id;
    logic [`BBL_LINE_ADDR_W-1:0] line;
    longint                      ready_at;
  } read_t;

  logic [`BBL_LINE_W-1:0] mem[logic [`BBL_LINE_ADDR_W-1:0]];
  read_t read_q[$];
  logic [`BBL_AXI_ID_W-1:0] aw_q[$];
  logic [`BBL_LINE_ADDR_W-1:0] aw_line_q[$];
  logic [`BBL_AXI_ID_W-1:0] b_q[$];
  logic [`BBL_AXI_DATA_W-1:0] w_beats[$];
  logic [`BBL_AXI_USER_W-1:0] w_users[$];

  int latency_min = 6;
  int latency_max = 20;
  bit hold_b = 1'b0;
  int write_count = 0;
  int read_count = 0;
  int poison_writes = 0;
  longint cycle = 0;
  logic [31:0] rng = 32'h1234_5678;

  logic r_busy;
  logic r_beat;
  read_t r_cur;

  // Initial contents of a word that was never written
  function automatic logic [31:0] init_word(logic [`BBL_LINE_ADDR_W-1:0] line, int word);
    return {line[19:0], word[3:0], 8'h5A};
  endfunction

  function automatic logic [`BBL_LINE_W-1:0] line_value(logic [`BBL_LINE_ADDR_W-1:0] line);
    logic [`BBL_LINE_W-1:0] value;
    if (mem.exists(line)) return mem[line];
    for (int word = 0; word < `BBL_WORDS; word++) begin
      value[word*`BBL_WORD_W+:`BBL_WORD_W] = init_word(line, word);
    end
    return value;
  endfunction

  function automatic int next_latency();
    rng = rng ^ (rng << 13);
    rng = rng ^ (rng >> 17);
    rng = rng ^ (rng << 5);
    return latency_min + int'(rng % (latency_max - latency_min + 1));
  endfunction

  function automatic void reseed(int seed);
    rng = 32'(seed) ^ 32'h9E37_79B9;
    if (rng == 0) rng = 32'h1;
  endfunction

  assign awready = !rst;
  assign wready = !rst;
  assign arready = !rst;
  assign bvalid = !rst && (b_q.size() != 0) && !hold_b;
  assign bid = (b_q.size() != 0) ? b_q[0] : '0;
  assign bresp = `BBL_AXI_RESP_OKAY;
  assign rvalid = !rst && r_busy;
  assign rid = r_cur.id;
  assign rresp = `BBL_AXI_RESP_OKAY;
  assign ruser = '0;
  assign rlast = r_beat;
  assign rdata = r_beat ? line_value(
      r_cur.line
  ) [`BBL_LINE_W-1:`BBL_HALF_W] : line_value(
      r_cur.line
  ) [`BBL_HALF_W-1:0];

  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (rst) begin
      read_q.delete();
      aw_q.delete();
      aw_line_q.delete();
      b_q.delete();
      w_beats.delete();
      w_users.delete();
      r_busy <= 1'b0;
      r_beat <= 1'b0;
    end else begin
      // Accept reads
      if (arvalid) begin
        read_t entry;
        entry.id = arid;
        entry.line = araddr[`BBL_ADDR_W-1:`BBL_OFFSET_W];
        entry.ready_at = cycle + longint'(next_latency());
        read_q.push_back(entry);
        read_count++;
      end

      // Return read data, two beats per line
      if (r_busy && rready) begin
        if (r_beat) begin
          r_busy <= 1'b0;
          r_beat <= 1'b0;
        end else begin
          r_beat <= 1'b1;
        end
      end else if (!r_busy && (read_q.size() != 0) && (read_q[0].ready_at <= cycle)) begin
        r_cur  <= read_q.pop_front();
        r_busy <= 1'b1;
        r_beat <= 1'b0;
      end

      // Collect writes
      if (awvalid) begin
        aw_q.push_back(awid);
        aw_line_q.push_back(awaddr[`BBL_ADDR_W-1:`BBL_OFFSET_W]);
      end
      if (wvalid) begin
        w_beats.push_back(wdata);
        w_users.push_back(wuser);
      end
      if ((aw_q.size() != 0) && (w_beats.size() >= 2)) begin
        logic [`BBL_LINE_ADDR_W-1:0] line;
        line = aw_line_q.pop_front();
        mem[line] = {w_beats[1], w_beats[0]};
        if ((w_users[0] != 0) || (w_users[1] != 0)) poison_writes++;
        void'(w_beats.pop_front());
        void'(w_beats.pop_front());
        void'(w_users.pop_front());
        void'(w_users.pop_front());
        b_q.push_back(aw_q.pop_front());
        write_count++;
      end
      if (bvalid && bready) begin
        void'(b_q.pop_front());
      end
    end
  end

endmodule
