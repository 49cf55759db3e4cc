// AXI4 memory model

`include "bbl_defs.vh"

module bbl_axi_mem
  import bbl_tb_pkg::*;
#(
    parameter int SLICE = 0
) (
    input  logic                       clk,
    input  logic                       rst,
    input  logic [  `BBL_AXI_ID_W-1:0] s_axi_awid,
    input  logic [    `BBL_ADDR_W-1:0] s_axi_awaddr,
    input  logic [                7:0] s_axi_awlen,
    input  logic [                2:0] s_axi_awsize,
    input  logic [                1:0] s_axi_awburst,
    input  logic                       s_axi_awvalid,
    output logic                       s_axi_awready,
    input  logic [`BBL_AXI_DATA_W-1:0] s_axi_wdata,
    input  logic [               31:0] s_axi_wstrb,
    input  logic [`BBL_AXI_USER_W-1:0] s_axi_wuser,
    input  logic                       s_axi_wlast,
    input  logic                       s_axi_wvalid,
    output logic                       s_axi_wready,
    output logic [  `BBL_AXI_ID_W-1:0] s_axi_bid,
    output logic [                1:0] s_axi_bresp,
    output logic                       s_axi_bvalid,
    input  logic                       s_axi_bready,
    input  logic [  `BBL_AXI_ID_W-1:0] s_axi_arid,
    input  logic [    `BBL_ADDR_W-1:0] s_axi_araddr,
    input  logic [                7:0] s_axi_arlen,
    input  logic [                2:0] s_axi_arsize,
    input  logic [                1:0] s_axi_arburst,
    input  logic                       s_axi_arvalid,
    output logic                       s_axi_arready,
    output logic [  `BBL_AXI_ID_W-1:0] s_axi_rid,
    output logic [`BBL_AXI_DATA_W-1:0] s_axi_rdata,
    output logic [                1:0] s_axi_rresp,
    output logic [`BBL_AXI_USER_W-1:0] s_axi_ruser,
    output logic                       s_axi_rlast,
    output logic                       s_axi_rvalid,
    input  logic                       s_axi_rready
);

  typedef struct {
    logic [3:0] id;
    laddr_t     line;
    line_t      data;
    mask_t      poison;
    int         error_beats;
    longint     ready;
    int         beat;
  } read_t;

  typedef struct {
    logic [3:0] id;
    laddr_t     line;
    longint     start;
  } aw_t;

  typedef struct {
    logic [255:0] data;
    logic [7:0]   user;
    logic         last;
    logic [31:0]  strb;
  } wbeat_t;

  typedef struct {
    logic [3:0] id;
    laddr_t     line;
    line_t      data;
    mask_t      poison;
    bit         error;
    longint     ready;
  } write_t;

  read_t           reads        [$];
  aw_t             aw_queue     [$];
  wbeat_t          w_queue      [$];
  write_t          writes       [$];
  int              read_current;
  bit              b_busy;
  longint unsigned rng;
  longint          reads_done;
  longint          writes_done;

  initial rng = rng_seed(200 + SLICE);

  function automatic int latency();
    return knob_axi_lat_min + int'(rng_below(rng, knob_axi_lat_max - knob_axi_lat_min + 1));
  endfunction

  function automatic void check_burst(string channel, logic [39:0] addr, logic [7:0] len,
                                      logic [2:0] size, logic [1:0] burst);
    if (len != `BBL_AXI_LEN || size != `BBL_AXI_SIZE || burst != `BBL_AXI_BURST_INCR ||
        addr[5:0] != 0)
      fail($sformatf(
           "slice %0d %s: burst addr %h len %0d size %0d burst %0d is not one line",
           SLICE,
           channel,
           addr,
           len,
           size,
           burst
           ));
    if (home_of(line_of(addr)) != SLICE)
      fail($sformatf(
           "slice %0d %s: line %h is homed at slice %0d",
           SLICE,
           channel,
           line_of(
               addr
           ),
           home_of(
               line_of(addr)
           )
           ));
  endfunction

  // Oldest read of each ID may return, any ID first
  function automatic int pick_read();
    int candidates[$];
    for (int i = 0; i < reads.size(); i++) begin
      bit older_same_id = 0;
      for (int j = 0; j < i; j++) if (reads[j].id == reads[i].id) older_same_id = 1;
      if (!older_same_id && reads[i].ready <= longint'(cycle)) candidates.push_back(i);
    end
    if (candidates.size() == 0) return -1;
    return candidates[rng_below(rng, candidates.size())];
  endfunction

  always @(posedge clk) begin
    if (rst) begin
      s_axi_awready <= 1'b0;
      s_axi_wready  <= 1'b0;
      s_axi_arready <= 1'b0;
      s_axi_bvalid  <= 1'b0;
      s_axi_rvalid  <= 1'b0;
      s_axi_rlast   <= 1'b0;
      s_axi_bid     <= '0;
      s_axi_bresp   <= '0;
      s_axi_rid     <= '0;
      s_axi_rdata   <= '0;
      s_axi_rresp   <= '0;
      s_axi_ruser   <= '0;
      reads.delete();
      aw_queue.delete();
      w_queue.delete();
      writes.delete();
      read_current = -1;
      b_busy       = 0;
    end else begin

      // Read address
      if (s_axi_arvalid && s_axi_arready) begin
        read_t entry;
        automatic laddr_t line = line_of(s_axi_araddr);
        check_burst("AR", s_axi_araddr, s_axi_arlen, s_axi_arsize, s_axi_arburst);
        if (reads.size() >= `BBL_AXI_READS)
          fail($sformatf("slice %0d: more than %0d reads outstanding", SLICE, `BBL_AXI_READS));
        entry.id = s_axi_arid;
        entry.line = line;
        entry.data = ddr_read(line);
        entry.poison = ddr_poison[line];
        entry.error_beats = axi_read_error.exists(line) ? axi_read_error[line] : 0;
        entry.ready = cycle + latency();
        entry.beat = 0;
        reads.push_back(entry);
      end
      s_axi_arready <= rng_pct(rng, knob_axi_ready_pct);

      // Read data
      if (s_axi_rvalid && s_axi_rready) begin
        reads[read_current].beat++;
        if (reads[read_current].beat == 2) begin
          reads.delete(read_current);
          reads_done++;
        end
        read_current = -1;
      end
      if (!s_axi_rvalid || s_axi_rready) begin
        automatic int pick = -1;
        for (int i = 0; i < reads.size(); i++)
        if (reads[i].beat == 1 && !knob_axi_interleave) pick = i;
        if (pick < 0) pick = pick_read();
        if (pick >= 0) begin
          automatic int beat = reads[pick].beat;
          read_current = pick;
          s_axi_rvalid <= 1'b1;
          s_axi_rid <= reads[pick].id;
          s_axi_rdata <= reads[pick].data[beat*256+:256];
          s_axi_ruser <= reads[pick].poison[beat*8+:8];
          s_axi_rresp <= reads[pick].error_beats[beat] ? `BBL_AXI_RESP_SLVERR : `BBL_AXI_RESP_OKAY;
          s_axi_rlast <= (beat == 1);
        end else begin
          s_axi_rvalid <= 1'b0;
          s_axi_rlast  <= 1'b0;
        end
      end

      // Write address and data
      if (s_axi_awvalid && s_axi_awready) begin
        aw_t entry;
        check_burst("AW", s_axi_awaddr, s_axi_awlen, s_axi_awsize, s_axi_awburst);
        entry.id = s_axi_awid;
        entry.line = line_of(s_axi_awaddr);
        entry.start = cycle;
        aw_queue.push_back(entry);
        if (aw_queue.size() + writes.size() + (b_busy ? 1 : 0) > `BBL_AXI_WRITES)
          fail($sformatf("slice %0d: more than %0d writes outstanding", SLICE, `BBL_AXI_WRITES));
      end
      if (s_axi_wvalid && s_axi_wready) begin
        wbeat_t beat;
        beat.data = s_axi_wdata;
        beat.user = s_axi_wuser;
        beat.last = s_axi_wlast;
        beat.strb = s_axi_wstrb;
        w_queue.push_back(beat);
      end
      s_axi_awready <= rng_pct(rng, knob_axi_ready_pct);
      s_axi_wready  <= rng_pct(rng, knob_axi_ready_pct);
      if (aw_queue.size() != 0 && w_queue.size() >= 2) begin
        automatic aw_t    aw = aw_queue.pop_front();
        automatic wbeat_t first = w_queue.pop_front();
        automatic wbeat_t second = w_queue.pop_front();
        write_t entry;
        if (first.last || !second.last)
          fail($sformatf("slice %0d: write to line %h has wlast on the wrong beat", SLICE, aw.line
               ));
        if (first.strb != '1 || second.strb != '1)
          fail(
              $sformatf(
              "slice %0d: write to line %h has wstrb %h %h", SLICE, aw.line, first.strb, second.strb
              ));
        entry.id = aw.id;
        entry.line = aw.line;
        entry.data = {second.data, first.data};
        entry.poison = {second.user, first.user};
        entry.error = axi_write_error.exists(aw.line);
        entry.ready = cycle + latency();
        writes.push_back(entry);
      end

      // Write response; memory takes the data when the response is given
      if (s_axi_bvalid && s_axi_bready) begin
        b_busy = 0;
        s_axi_bvalid <= 1'b0;
      end
      if (!b_busy) begin
        for (int i = 0; i < writes.size(); i++) begin
          automatic bit older_same_id = 0;
          for (int j = 0; j < i; j++) if (writes[j].id == writes[i].id) older_same_id = 1;
          if (older_same_id || writes[i].ready > longint'(cycle)) continue;
          if (!writes[i].error) begin
            ddr_data[writes[i].line]   = writes[i].data;
            ddr_poison[writes[i].line] = writes[i].poison;
          end
          s_axi_bvalid <= 1'b1;
          s_axi_bid <= writes[i].id;
          s_axi_bresp <= writes[i].error ? `BBL_AXI_RESP_SLVERR : `BBL_AXI_RESP_OKAY;
          writes.delete(i);
          writes_done++;
          b_busy = 1;
          break;
        end
      end
    end
  end

  // Transactions still open
  function automatic int pending();
    return reads.size() + aw_queue.size() + writes.size() + (b_busy ? 1 : 0);
  endfunction

endmodule
