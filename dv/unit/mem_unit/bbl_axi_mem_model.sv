// AXI memory model

`include "bbl_defs.vh"

module bbl_axi_mem_model (
    input logic clk,
    input logic rst,

    input  logic [    `BBL_AXI_ID_W-1:0] m_axi_awid,
    input  logic [      `BBL_ADDR_W-1:0] m_axi_awaddr,
    input  logic [                  7:0] m_axi_awlen,
    input  logic [                  2:0] m_axi_awsize,
    input  logic [                  1:0] m_axi_awburst,
    input  logic                         m_axi_awvalid,
    output logic                         m_axi_awready,
    input  logic [  `BBL_AXI_DATA_W-1:0] m_axi_wdata,
    input  logic [`BBL_AXI_DATA_W/8-1:0] m_axi_wstrb,
    input  logic [  `BBL_AXI_USER_W-1:0] m_axi_wuser,
    input  logic                         m_axi_wlast,
    input  logic                         m_axi_wvalid,
    output logic                         m_axi_wready,
    output logic [    `BBL_AXI_ID_W-1:0] m_axi_bid,
    output logic [                  1:0] m_axi_bresp,
    output logic                         m_axi_bvalid,
    input  logic                         m_axi_bready,
    input  logic [    `BBL_AXI_ID_W-1:0] m_axi_arid,
    input  logic [      `BBL_ADDR_W-1:0] m_axi_araddr,
    input  logic [                  7:0] m_axi_arlen,
    input  logic [                  2:0] m_axi_arsize,
    input  logic [                  1:0] m_axi_arburst,
    input  logic                         m_axi_arvalid,
    output logic                         m_axi_arready,
    output logic [    `BBL_AXI_ID_W-1:0] m_axi_rid,
    output logic [  `BBL_AXI_DATA_W-1:0] m_axi_rdata,
    output logic [                  1:0] m_axi_rresp,
    output logic [  `BBL_AXI_USER_W-1:0] m_axi_ruser,
    output logic                         m_axi_rlast,
    output logic                         m_axi_rvalid,
    input  logic                         m_axi_rready
);

  localparam LINE_ADDR_W = `BBL_LINE_ADDR_W;
  localparam OFFSET_W = `BBL_OFFSET_W;
  localparam HALF_W = `BBL_HALF_W;
  localparam HALF_WORDS = `BBL_HALF_WORDS;
  localparam WORDS = `BBL_WORDS;
  localparam WORD_W = `BBL_WORD_W;
  localparam LINE_W = `BBL_LINE_W;
  localparam IDS = 1 << `BBL_AXI_ID_W;

  typedef logic [LINE_ADDR_W-1:0] line_addr_t;

  typedef struct {
    logic [`BBL_AXI_ID_W-1:0] id;
    line_addr_t addr;
    longint due;
    logic beat;
  } read_job_t;

  typedef struct {
    logic [`BBL_AXI_ID_W-1:0] id;
    line_addr_t addr;
    longint due;
    logic error;
  } write_job_t;

  typedef struct {
    logic [`BBL_AXI_ID_W-1:0] id;
    line_addr_t addr;
  } aw_entry_t;

  typedef struct {
    logic [HALF_W-1:0] data;
    logic [HALF_WORDS-1:0] user;
    logic last;
  } w_entry_t;

  // Stored lines; a line never written reads as its seed pattern
  logic [LINE_W-1:0] mem_data[line_addr_t];
  logic [WORDS-1:0] mem_poison[line_addr_t];

  // Error injection by line: 1 SLVERR, 2 DECERR
  int read_error[line_addr_t];
  bit write_error[line_addr_t];

  // Knobs, in percent and cycles
  int ar_ready_pct = 70;
  int r_valid_pct = 80;
  int aw_ready_pct = 70;
  int w_ready_pct = 70;
  int b_valid_pct = 80;
  int read_lat_min = 4;
  int read_lat_max = 40;
  int write_lat_min = 4;
  int write_lat_max = 40;
  bit hold_reads = 0;

  // Results
  int violations = 0;
  int reads_accepted = 0;
  int writes_done = 0;
  int reads_out = 0;
  int reads_out_max = 0;
  int reads_by_line[line_addr_t];
  int writes_pending[line_addr_t];

  read_job_t read_jobs[$];
  write_job_t write_jobs[$];
  aw_entry_t aw_queue[$];
  w_entry_t w_queue[$];
  write_job_t b_current;
  bit read_id_busy[IDS];
  longint cycle = 0;

  function automatic logic [WORD_W-1:0] seed_word(line_addr_t addr, int word);
    logic [63:0] mix;
    mix = ({30'd0, addr} * 64'd16 + 64'(word) + 64'd1) * 64'h9E37_79B9_7F4A_7C15;
    return mix[63:32] ^ mix[31:0];
  endfunction

  function automatic void peek(input line_addr_t addr, output logic [LINE_W-1:0] data,
                               output logic [WORDS-1:0] poison);
    if (mem_data.exists(addr)) begin
      data   = mem_data[addr];
      poison = mem_poison[addr];
    end else begin
      for (int word = 0; word < WORDS; word++) begin
        data[word*WORD_W+:WORD_W] = seed_word(addr, word);
      end
      poison = '0;
    end
  endfunction

  function automatic bit chance(int pct);
    return ($urandom % 100) < pct;
  endfunction

  function automatic longint latency(int low, int high);
    return longint'(low + ($urandom % (high - low + 1)));
  endfunction

  function automatic void fail(string text);
    violations++;
    $display("[%0t] axi model: %s", $time, text);
  endfunction

  function automatic bit idle();
    return read_jobs.size() == 0 && write_jobs.size() == 0 && aw_queue.size() == 0 &&
        w_queue.size() == 0 && !m_axi_rvalid && !m_axi_bvalid;
  endfunction

  // Serve the five channels
  always @(posedge clk) begin
    line_addr_t addr;
    logic [LINE_W-1:0] line_data;
    logic [WORDS-1:0] line_poison;
    int due_list[$];
    int pick;
    bit r_free;
    bit b_free;

    cycle++;
    if (rst) begin
      read_jobs.delete();
      write_jobs.delete();
      aw_queue.delete();
      w_queue.delete();
      writes_pending.delete();
      foreach (read_id_busy[id]) read_id_busy[id] = 0;
      reads_out = 0;
      m_axi_arready <= 1'b0;
      m_axi_awready <= 1'b0;
      m_axi_wready  <= 1'b0;
      m_axi_rvalid  <= 1'b0;
      m_axi_bvalid  <= 1'b0;
    end else begin
      // Accept a read
      if (m_axi_arvalid && m_axi_arready) begin
        addr = m_axi_araddr[`BBL_ADDR_W-1:OFFSET_W];
        if (m_axi_arlen != `BBL_AXI_LEN || m_axi_arsize != `BBL_AXI_SIZE ||
            m_axi_arburst != `BBL_AXI_BURST_INCR || m_axi_araddr[OFFSET_W-1:0] != 0) begin
          fail($sformatf("bad read burst at %h", m_axi_araddr));
        end
        if (read_id_busy[m_axi_arid]) begin
          fail($sformatf("read ID %0d reused while outstanding", m_axi_arid));
        end
        if (writes_pending.exists(addr) && writes_pending[addr] > 0) begin
          fail($sformatf("read of line %h while its write is outstanding", addr));
        end
        read_id_busy[m_axi_arid] = 1;
        read_jobs.push_back('{m_axi_arid, addr, cycle + latency(read_lat_min, read_lat_max), 1'b0});
        reads_accepted++;
        reads_out++;
        if (reads_out > reads_out_max) begin
          reads_out_max = reads_out;
        end
        if (reads_by_line.exists(addr)) begin
          reads_by_line[addr]++;
        end else begin
          reads_by_line[addr] = 1;
        end
      end
      m_axi_arready <= chance(ar_ready_pct);

      // Return read beats in any order across IDs
      r_free = !m_axi_rvalid;
      if (m_axi_rvalid && m_axi_rready) begin
        r_free = 1;
        foreach (read_jobs[index]) begin
          if (read_jobs[index].id == m_axi_rid) begin
            pick = index;
          end
        end
        if (read_jobs[pick].beat) begin
          read_id_busy[read_jobs[pick].id] = 0;
          read_jobs.delete(pick);
          reads_out--;
        end else begin
          read_jobs[pick].beat = 1'b1;
        end
      end
      if (r_free) begin
        due_list.delete();
        foreach (read_jobs[index]) begin
          if (read_jobs[index].due <= cycle) begin
            due_list.push_back(index);
          end
        end
        if (!hold_reads && due_list.size() > 0 && chance(r_valid_pct)) begin
          pick = due_list[$urandom%due_list.size()];
          peek(read_jobs[pick].addr, line_data, line_poison);
          m_axi_rvalid <= 1'b1;
          m_axi_rid <= read_jobs[pick].id;
          m_axi_rdata <= line_data[read_jobs[pick].beat*HALF_W+:HALF_W];
          m_axi_ruser <= line_poison[read_jobs[pick].beat*HALF_WORDS+:HALF_WORDS];
          m_axi_rlast <= read_jobs[pick].beat;
          if (read_error.exists(read_jobs[pick].addr)) begin
            m_axi_rresp <= (read_error[read_jobs[pick].addr] == 2) ? `BBL_AXI_RESP_DECERR :
                `BBL_AXI_RESP_SLVERR;
          end else begin
            m_axi_rresp <= `BBL_AXI_RESP_OKAY;
          end
        end else begin
          m_axi_rvalid <= 1'b0;
        end
      end

      // Accept a write address
      if (m_axi_awvalid && m_axi_awready) begin
        addr = m_axi_awaddr[`BBL_ADDR_W-1:OFFSET_W];
        if (m_axi_awlen != `BBL_AXI_LEN || m_axi_awsize != `BBL_AXI_SIZE ||
            m_axi_awburst != `BBL_AXI_BURST_INCR || m_axi_awaddr[OFFSET_W-1:0] != 0) begin
          fail($sformatf("bad write burst at %h", m_axi_awaddr));
        end
        if (writes_pending.exists(addr) && writes_pending[addr] > 0) begin
          fail($sformatf("second write of line %h while the first is outstanding", addr));
          writes_pending[addr]++;
        end else begin
          writes_pending[addr] = 1;
        end
        aw_queue.push_back('{m_axi_awid, addr});
      end
      m_axi_awready <= chance(aw_ready_pct);

      // Accept write data
      if (m_axi_wvalid && m_axi_wready) begin
        if (!(&m_axi_wstrb)) begin
          fail("partial write strobe");
        end
        w_queue.push_back('{m_axi_wdata, m_axi_wuser, m_axi_wlast});
      end
      m_axi_wready <= chance(w_ready_pct);

      // Apply a complete write
      if (aw_queue.size() > 0 && w_queue.size() >= 2) begin
        addr = aw_queue[0].addr;
        if (w_queue[0].last || !w_queue[1].last) begin
          fail("wlast not on the second beat");
        end
        if (!write_error.exists(addr)) begin
          mem_data[addr]   = {w_queue[1].data, w_queue[0].data};
          mem_poison[addr] = {w_queue[1].user, w_queue[0].user};
        end
        write_jobs.push_back('{aw_queue[0].id, addr, cycle + latency(write_lat_min, write_lat_max),
                             write_error.exists(addr)});
        aw_queue.pop_front();
        void'(w_queue.pop_front());
        void'(w_queue.pop_front());
        writes_done++;
      end

      // Return write responses in any order
      b_free = !m_axi_bvalid;
      if (m_axi_bvalid && m_axi_bready) begin
        b_free = 1;
        writes_pending[b_current.addr]--;
      end
      if (b_free) begin
        due_list.delete();
        foreach (write_jobs[index]) begin
          if (write_jobs[index].due <= cycle) begin
            due_list.push_back(index);
          end
        end
        if (due_list.size() > 0 && chance(b_valid_pct)) begin
          pick = due_list[$urandom%due_list.size()];
          b_current = write_jobs[pick];
          write_jobs.delete(pick);
          m_axi_bvalid <= 1'b1;
          m_axi_bid <= b_current.id;
          m_axi_bresp <= b_current.error ? `BBL_AXI_RESP_SLVERR : `BBL_AXI_RESP_OKAY;
        end else begin
          m_axi_bvalid <= 1'b0;
        end
      end
    end
  end

endmodule
