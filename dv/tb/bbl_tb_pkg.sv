// System testbench common types

`include "bbl_defs.vh"

package bbl_tb_pkg;

  typedef logic [`BBL_LINE_ADDR_W-1:0] laddr_t;
  typedef logic [`BBL_LINE_ADDR_W+`BBL_WORD_IDX_W-1:0] waddr_t;
  typedef logic [`BBL_LINE_W-1:0] line_t;
  typedef logic [`BBL_MASK_W-1:0] mask_t;
  typedef logic [`BBL_REQ_FLIT_W-1:0] req_flit_t;
  typedef logic [`BBL_HALF_FLIT_W-1:0] half_flit_t;

  // Planes and port numbering of the NoC model
  localparam int PLANE_REQ = 0;
  localparam int PLANE_FWD = 1;
  localparam int PLANE_RSP = 2;
  localparam int AGENTS = `BBL_AGENTS;
  localparam int SLICES = `BBL_SLICES;
  localparam int FIRST_CU = 4;
  localparam int FIRST_ACC = 12;

  // Message header
  typedef struct {
    logic [`BBL_MSG_W-1:0]     mtype;
    logic [`BBL_NODE_W-1:0]    src;
    logic [`BBL_NODE_W-1:0]    dst;
    laddr_t                    addr;
    mask_t                     mask;
    logic [`BBL_AGENT_W-1:0]   req;
    logic [`BBL_TXN_W-1:0]     txn;
    logic [`BBL_TSB_IDX_W-1:0] htxn;
    logic [`BBL_AMO_W-1:0]     amo;
    logic                      half;
  } hdr_t;

  // Whole message, line data and per-word poison
  typedef struct {
    hdr_t  hdr;
    line_t data;
    mask_t poison;
  } msg_t;

  // Program operations
  typedef enum int {
    OP_LOAD,
    OP_STORE,
    OP_AMO,
    OP_COUNT,
    OP_RELEASE,
    OP_ACQUIRE,
    OP_BARRIER,
    OP_IDLE,
    OP_FLUSH,
    OP_POINT,
    OP_END,
    OP_ATOMIC
  } op_kind_e;

  typedef struct {
    op_kind_e    kind;
    logic [39:0] addr;
    logic [31:0] data;
    logic [31:0] data_hi;
    logic [3:0]  amo;
    logic        wide;
    logic        aq;
    logic        rl;
    int          variant;
    int          delay;
  } op_t;

  // Variants that select a request type in the agent models
  localparam int VAR_PLAIN = 0;
  localparam int VAR_SHARED = 1;
  localparam int VAR_WTFWD = 2;
  localparam int VAR_COALESCE = 3;
  localparam int VAR_FULL = 4;
  localparam int VAR_WORD = 5;
  localparam int VAR_FENCE = 0;
  localparam int VAR_AMO_FLAG = 1;
  localparam int VAR_FENCE_BOTH = 2;

  // Run state
  longint unsigned seed = 1;
  longint unsigned cycle = 0;
  int pass_count = 0;
  int fail_count = 0;
  int fail_limit = 20;
  bit verbose = 0;
  string test_name = "";

  // Knobs, set from plusargs by the test
  int knob_noc_delay_max[3] = '{4, 4, 4};
  int knob_credit_delay_max[3] = '{2, 2, 2};
  int knob_out_stall_pct[3] = '{10, 10, 10};
  bit knob_whole_msgs = 0;
  int knob_axi_lat_min = 8;
  int knob_axi_lat_max = 40;
  int knob_axi_ready_pct = 70;
  bit knob_axi_interleave = 1;
  int knob_req_bound = 20000;
  int knob_retry_limit = 8;
  bit knob_home_atomics = 0;
  bit knob_wtfwd = 0;
  int knob_agent_ready_pct = 80;
  bit knob_allow_illegal = 0;
  int knob_misroute_wb = -1;

  // Options of the build as the BUILD register reports them
  bit build_amo = 1;
  bit build_acc = 1;
  bit build_pred = 1;

  // Agents 12 to 15 are accelerator caches only when ACC_EN is 1
  function automatic bit cache_agent(int agent);
    return build_acc && agent >= FIRST_ACC;
  endfunction

  // Class of each agent as the NoC sets the request pool
  logic [31:0] class_map = `BBL_CLASS_MAP_RESET;

  // Program of each agent and the barrier between phases
  op_t prog[AGENTS][$];
  bit agent_active[AGENTS];
  int barrier_arrived = 0;
  int barrier_phase = 0;
  bit agent_done[AGENTS];
  bit at_point[AGENTS];

  // Memory behind the four AXI ports
  line_t ddr_data[laddr_t];
  mask_t ddr_poison[laddr_t];
  int axi_read_error[laddr_t];
  bit axi_write_error[laddr_t];

  // Result reporting
  function automatic void fail(string text);
    fail_count++;
    $display("[%0d] ERROR %s", cycle, text);
    if (fail_count >= fail_limit) begin
      $display("[%0d] too many errors, stopping", cycle);
      $display("%0d passed, %0d failed", pass_count, fail_count);
      $fatal(1, "%s failed", test_name);
    end
  endfunction

  function automatic void pass();
    pass_count++;
  endfunction

  function automatic void check(bit ok, string text);
    if (ok) pass_count++;
    else fail(text);
  endfunction

  function automatic void note(string text);
    $display("[%0d] %s", cycle, text);
  endfunction

  function automatic void finish_test();
    $display("%0d passed, %0d failed", pass_count, fail_count);
    if (fail_count != 0) $fatal(1, "%s failed", test_name);
    $finish;
  endfunction

  // Seeded generators
  function automatic longint unsigned mix64(longint unsigned value);
    longint unsigned z = value + 64'h9E37_79B9_7F4A_7C15;
    z = (z ^ (z >> 30)) * 64'hBF58_476D_1CE4_E5B9;
    z = (z ^ (z >> 27)) * 64'h94D0_49BB_1331_11EB;
    return z ^ (z >> 31);
  endfunction

  function automatic longint unsigned rng_seed(int stream);
    return mix64(seed * 1000003 + longint'(stream)) | 64'h1;
  endfunction

  function automatic longint unsigned rng_next(ref longint unsigned state);
    state ^= state << 13;
    state ^= state >> 7;
    state ^= state << 17;
    return state * 64'h2545_F491_4F6C_DD1D;
  endfunction

  function automatic int unsigned rng_below(ref longint unsigned state, input int unsigned limit);
    if (limit == 0) return 0;
    return int'((rng_next(state) >> 32) % limit);
  endfunction

  function automatic bit rng_pct(ref longint unsigned state, input int pct);
    return rng_below(state, 100) < pct;
  endfunction

  // Initial memory contents
  function automatic logic [31:0] init_word(laddr_t line, int word);
    return 32'(mix64(seed ^ (longint'(line) << 4) ^ longint'(word) ^ 64'h5EED_0000_0000));
  endfunction

  function automatic line_t init_line(laddr_t line);
    line_t data;
    for (int w = 0; w < `BBL_WORDS; w++) data[w*32+:32] = init_word(line, w);
    return data;
  endfunction

  function automatic line_t ddr_read(laddr_t line);
    if (!ddr_data.exists(line)) begin
      ddr_data[line]   = init_line(line);
      ddr_poison[line] = '0;
    end
    return ddr_data[line];
  endfunction

  function automatic mask_t ddr_read_poison(laddr_t line);
    void'(ddr_read(line));
    return ddr_poison[line];
  endfunction

  // Address helpers
  function automatic laddr_t line_of(logic [39:0] byte_addr);
    return byte_addr[39:6];
  endfunction

  function automatic int word_of(logic [39:0] byte_addr);
    return int'(byte_addr[5:2]);
  endfunction

  function automatic waddr_t waddr_of(logic [39:0] byte_addr);
    return byte_addr[39:2];
  endfunction

  function automatic logic [39:0] byte_addr(laddr_t line, int word);
    return {line, 4'(word), 2'b00};
  endfunction

  function automatic int home_of(laddr_t line);
    return int'(line[`BBL_SLICE_LSB+:`BBL_SLICE_W]);
  endfunction

  function automatic int class_of(int agent);
    return int'(class_map[2*agent+:2] == 2'd3 ? 2'd2 : class_map[2*agent+:2]);
  endfunction

  function automatic int popcount16(mask_t mask);
    int count = 0;
    for (int i = 0; i < 16; i++) count += mask[i];
    return count;
  endfunction

  // Message types
  function automatic bit is_request(logic [4:0] mtype);
    return mtype >= `BBL_REQ_V && mtype <= `BBL_REQ_WTFWD;
  endfunction

  function automatic bit is_forward(logic [4:0] mtype);
    return mtype >= `BBL_FWD_REQ_V && mtype <= `BBL_FWD_WTFWD;
  endfunction

  function automatic bit is_response(logic [4:0] mtype);
    return mtype >= `BBL_RSP_V && mtype <= `BBL_RSP_ERR;
  endfunction

  function automatic bit has_data(logic [4:0] mtype);
    case (mtype)
      `BBL_FWD_WTFWD, `BBL_RSP_V, `BBL_RSP_S, `BBL_RSP_ODATA, `BBL_RSP_RVK_O, `BBL_RSP_WTDATA:
      return 1;
      default: return 0;
    endcase
  endfunction

  function automatic string type_name(logic [4:0] mtype);
    case (mtype)
      `BBL_REQ_V: return "ReqV";
      `BBL_REQ_S: return "ReqS";
      `BBL_REQ_WT: return "ReqWT";
      `BBL_REQ_WTDATA: return "ReqWTdata";
      `BBL_REQ_O: return "ReqO";
      `BBL_REQ_ODATA: return "ReqOdata";
      `BBL_REQ_WB: return "ReqWB";
      `BBL_REQ_WTFWD: return "ReqWTfwd";
      `BBL_FWD_REQ_V: return "FwdReqV";
      `BBL_FWD_REQ_S: return "FwdReqS";
      `BBL_FWD_REQ_O: return "FwdReqO";
      `BBL_FWD_REQ_ODATA: return "FwdReqOdata";
      `BBL_FWD_INV: return "FwdInv";
      `BBL_FWD_RVK_O: return "FwdRvkO";
      `BBL_FWD_WB_ACK: return "FwdWBAck";
      `BBL_FWD_WTFWD: return "FwdWTfwd";
      `BBL_RSP_V: return "RspV";
      `BBL_RSP_S: return "RspS";
      `BBL_RSP_O: return "RspO";
      `BBL_RSP_ODATA: return "RspOdata";
      `BBL_RSP_INV_ACK: return "RspInvAck";
      `BBL_RSP_NACK: return "RspNack";
      `BBL_RSP_RVK_O: return "RspRvkO";
      `BBL_RSP_WT: return "RspWT";
      `BBL_RSP_WTDATA: return "RspWTdata";
      `BBL_RSP_ERR: return "RspErr";
      default: return $sformatf("type%0h", mtype);
    endcase
  endfunction

  // Header packing
  function automatic logic [`BBL_HDR_W-1:0] pack_hdr(hdr_t hdr);
    logic [`BBL_HDR_W-1:0] bits = '0;
    bits[`BBL_HDR_TYPE_MSB:`BBL_HDR_TYPE_LSB] = hdr.mtype;
    bits[`BBL_HDR_SRC_MSB:`BBL_HDR_SRC_LSB]   = hdr.src;
    bits[`BBL_HDR_DST_MSB:`BBL_HDR_DST_LSB]   = hdr.dst;
    bits[`BBL_HDR_ADDR_MSB:`BBL_HDR_ADDR_LSB] = hdr.addr;
    bits[`BBL_HDR_MASK_MSB:`BBL_HDR_MASK_LSB] = hdr.mask;
    bits[`BBL_HDR_REQ_MSB:`BBL_HDR_REQ_LSB]   = hdr.req;
    bits[`BBL_HDR_TXN_MSB:`BBL_HDR_TXN_LSB]   = hdr.txn;
    bits[`BBL_HDR_HTXN_MSB:`BBL_HDR_HTXN_LSB] = hdr.htxn;
    bits[`BBL_HDR_AMO_MSB:`BBL_HDR_AMO_LSB]   = hdr.amo;
    bits[`BBL_HDR_HALF_BIT]                   = hdr.half;
    return bits;
  endfunction

  function automatic hdr_t unpack_hdr(logic [`BBL_HDR_W-1:0] bits);
    hdr_t hdr;
    hdr.mtype = bits[`BBL_HDR_TYPE_MSB:`BBL_HDR_TYPE_LSB];
    hdr.src   = bits[`BBL_HDR_SRC_MSB:`BBL_HDR_SRC_LSB];
    hdr.dst   = bits[`BBL_HDR_DST_MSB:`BBL_HDR_DST_LSB];
    hdr.addr  = bits[`BBL_HDR_ADDR_MSB:`BBL_HDR_ADDR_LSB];
    hdr.mask  = bits[`BBL_HDR_MASK_MSB:`BBL_HDR_MASK_LSB];
    hdr.req   = bits[`BBL_HDR_REQ_MSB:`BBL_HDR_REQ_LSB];
    hdr.txn   = bits[`BBL_HDR_TXN_MSB:`BBL_HDR_TXN_LSB];
    hdr.htxn  = bits[`BBL_HDR_HTXN_MSB:`BBL_HDR_HTXN_LSB];
    hdr.amo   = bits[`BBL_HDR_AMO_MSB:`BBL_HDR_AMO_LSB];
    hdr.half  = bits[`BBL_HDR_HALF_BIT];
    return hdr;
  endfunction

  function automatic string hdr_text(hdr_t hdr);
    return $sformatf(
        "%s src %0d dst %0d line %h mask %h req %0d txn %0d htxn %0d amo %0d half %0d",
        type_name(
            hdr.mtype
        ),
        hdr.src,
        hdr.dst,
        hdr.addr,
        hdr.mask,
        hdr.req,
        hdr.txn,
        hdr.htxn,
        hdr.amo,
        hdr.half
    );
  endfunction

  // Request flits carry the whole line
  function automatic req_flit_t make_req_flit(msg_t msg);
    req_flit_t flit = '0;
    flit[`BBL_HDR_W-1:0] = pack_hdr(msg.hdr);
    flit[`BBL_REQ_DATA_MSB:`BBL_REQ_DATA_LSB] = msg.data;
    flit[`BBL_REQ_POISON_MSB:`BBL_REQ_POISON_LSB] = msg.poison;
    return flit;
  endfunction

  function automatic msg_t parse_req_flit(req_flit_t flit);
    msg_t msg;
    msg.hdr    = unpack_hdr(flit[`BBL_HDR_W-1:0]);
    msg.data   = flit[`BBL_REQ_DATA_MSB:`BBL_REQ_DATA_LSB];
    msg.poison = flit[`BBL_REQ_POISON_MSB:`BBL_REQ_POISON_LSB];
    return msg;
  endfunction

  function automatic mask_t half_words(logic half);
    return half ? 16'hFF00 : 16'h00FF;
  endfunction

  // Words that one forward or response flit carries or concerns
  function automatic mask_t flit_words(hdr_t hdr);
    if (has_data(hdr.mtype)) return hdr.mask & half_words(hdr.half);
    return hdr.mask;
  endfunction

  // Number of flits of a forward or response message
  function automatic int msg_flits(hdr_t hdr);
    if (!has_data(hdr.mtype)) return 1;
    return ((hdr.mask[7:0] != 0) ? 1 : 0) + ((hdr.mask[15:8] != 0) ? 1 : 0);
  endfunction

  function automatic void split_msg(msg_t msg, ref half_flit_t flits[$]);
    half_flit_t flit;
    hdr_t hdr = msg.hdr;
    if (!has_data(hdr.mtype)) begin
      hdr.half = 0;
      flit = '0;
      flit[`BBL_HDR_W-1:0] = pack_hdr(hdr);
      flits.push_back(flit);
      return;
    end
    for (int half = 0; half < 2; half++) begin
      if ((hdr.mask & half_words(half[0])) == 0) continue;
      hdr.half = half[0];
      flit = '0;
      flit[`BBL_HDR_W-1:0] = pack_hdr(hdr);
      flit[`BBL_FLIT_DATA_MSB:`BBL_FLIT_DATA_LSB] = msg.data[half*256+:256];
      flit[`BBL_FLIT_POISON_MSB:`BBL_FLIT_POISON_LSB] = msg.poison[half*8+:8];
      flits.push_back(flit);
    end
  endfunction

  // Merge one half flit into a message being assembled
  function automatic void merge_flit(ref msg_t msg, input half_flit_t flit);
    hdr_t hdr = unpack_hdr(flit[`BBL_HDR_W-1:0]);
    msg.hdr = hdr;
    if (has_data(hdr.mtype)) begin
      msg.data[hdr.half*256+:256] = flit[`BBL_FLIT_DATA_MSB:`BBL_FLIT_DATA_LSB];
      msg.poison[hdr.half*8+:8]   = flit[`BBL_FLIT_POISON_MSB:`BBL_FLIT_POISON_LSB];
    end
  endfunction

  // Atomic arithmetic of the reference
  function automatic logic [63:0] amo_apply(logic [3:0] code, logic [63:0] old_value,
                                            logic [63:0] operand, bit wide);
    logic [63:0] a = wide ? old_value : {32'b0, old_value[31:0]};
    logic [63:0] b = wide ? operand : {32'b0, operand[31:0]};
    logic signed [63:0] sa = wide ? $signed(a) : $signed({{32{a[31]}}, a[31:0]});
    logic signed [63:0] sb = wide ? $signed(b) : $signed({{32{b[31]}}, b[31:0]});
    logic [63:0] result;
    case (code)
      `BBL_AMO_SWAP: result = b;
      `BBL_AMO_ADD: result = a + b;
      `BBL_AMO_AND: result = a & b;
      `BBL_AMO_OR: result = a | b;
      `BBL_AMO_XOR: result = a ^ b;
      `BBL_AMO_MIN: result = (sa < sb) ? a : b;
      `BBL_AMO_MAX: result = (sa > sb) ? a : b;
      `BBL_AMO_MINU: result = (a < b) ? a : b;
      `BBL_AMO_MAXU: result = (a > b) ? a : b;
      default: result = a;
    endcase
    return wide ? result : {32'b0, result[31:0]};
  endfunction

  // Barrier between program phases
  task automatic barrier_wait(int agent);
    int phase = barrier_phase;
    barrier_arrived++;
    wait (barrier_phase != phase);
  endtask

endpackage
