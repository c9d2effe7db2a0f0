// Unit testbench of tmc_axi_port and tmc_host_arb
module tb_axi_port;
  import tmc_pkg::*;

  localparam int ID_W = 4;
  localparam logic [PORT_W-1:0] PORT = 2'd2;
  localparam int HALF_BYTES = AXI_STRB_W;
  localparam int MAX_LINES = 64;
  localparam int POOL_SIZE = 64;

  typedef struct packed {
    logic [ID_W-1:0]       id;
    logic [AXI_ADDR_W-1:0] addr;
    logic [7:0]            len;
    logic [2:0]            size;
    logic [1:0]            burst;
    logic [3:0]            qos;
  } burst_t;

  typedef struct packed {
    logic [AXI_DATA_W-1:0] data;
    logic [AXI_STRB_W-1:0] strb;
    logic                  last;
  } beat_t;

  typedef struct packed {
    logic [LINE_ADDR_W-1:0] line;
    logic [MASK_W-1:0]      mask;
    logic [LINE_W-1:0]      data;
    logic [QOS_W-1:0]       qos;
    logic [31:0]            serial;
  } wline_t;

  typedef struct packed {
    logic [LINE_ADDR_W-1:0] line;
    logic [QOS_W-1:0]       qos;
  } rline_t;

  typedef struct packed {
    logic [ID_W-1:0] id;
    tmc_ar_desc_t    desc;
  } desc_t;

  typedef struct packed {
    logic [ID_W-1:0] id;
    logic [1:0]      resp;
    logic [31:0]     serial;
  } bresp_t;

  typedef enum int {
    STRB_FULL,
    STRB_RANDOM,
    STRB_NONE
  } strb_mode_e;

  // DUT signals
  logic                                                       clk;
  logic                                                       rst_n;
  tmc_cfg_t                                                   cfg;
  logic                                                       awvalid;
  logic                                                       awready;
  burst_t                                                     aw;
  logic                                                       wvalid;
  logic                                                       wready;
  beat_t                                                      w;
  logic                                                       bvalid;
  logic                                                       bready;
  logic          [  ID_W-1:0]                                 bid;
  logic          [       1:0]                                 bresp;
  logic                                                       arvalid;
  logic                                                       arready;
  burst_t                                                     ar;
  logic                                                       desc_valid;
  logic                                                       desc_ready;
  logic          [  ID_W-1:0]                                 desc_id;
  tmc_ar_desc_t                                               desc;
  logic                                                       rd_valid;
  logic                                                       rd_grant;
  tmc_line_req_t                                              rd_req;
  logic                                                       wr_valid;
  logic                                                       wr_grant;
  tmc_line_req_t                                              wr_req;
  logic          [LINE_W-1:0]                                 wr_data;
  logic          [MASK_W-1:0]                                 wr_mask;
  logic          [NUM_SC-1:0][ WQ_DEPTH-1:0][LINE_ADDR_W-1:0] wq_line;
  logic          [NUM_SC-1:0][ WQ_DEPTH-1:0]                  wq_pending;
  logic          [NUM_SC-1:0][NUM_BANKS-1:0]                  bank_open;
  logic          [NUM_SC-1:0][NUM_BANKS-1:0][      ROW_W-1:0] bank_row;

  // tables as seen by the DUT in the previous cycle
  logic          [NUM_SC-1:0][ WQ_DEPTH-1:0][LINE_ADDR_W-1:0] prev_wq_line;
  logic          [NUM_SC-1:0][ WQ_DEPTH-1:0]                  prev_wq_pending;
  logic          [NUM_SC-1:0][NUM_BANKS-1:0]                  prev_bank_open;
  logic          [NUM_SC-1:0][NUM_BANKS-1:0][      ROW_W-1:0] prev_bank_row;

  tmc_axi_port #(
    .ID_W(ID_W),
    .PORT(PORT)
  ) dut (
    .clk            (clk),
    .rst_n          (rst_n),
    .i_cfg          (cfg),
    .i_awvalid      (awvalid),
    .o_awready      (awready),
    .i_awid         (aw.id),
    .i_awaddr       (aw.addr),
    .i_awlen        (aw.len),
    .i_awsize       (aw.size),
    .i_awburst      (aw.burst),
    .i_awlock       (1'b0),
    .i_awcache      (4'h3),
    .i_awprot       (3'h0),
    .i_awqos        (aw.qos),
    .i_wvalid       (wvalid),
    .o_wready       (wready),
    .i_wdata        (w.data),
    .i_wstrb        (w.strb),
    .i_wlast        (w.last),
    .o_bvalid       (bvalid),
    .i_bready       (bready),
    .o_bid          (bid),
    .o_bresp        (bresp),
    .i_arvalid      (arvalid),
    .o_arready      (arready),
    .i_arid         (ar.id),
    .i_araddr       (ar.addr),
    .i_arlen        (ar.len),
    .i_arsize       (ar.size),
    .i_arburst      (ar.burst),
    .i_arlock       (1'b0),
    .i_arcache      (4'h3),
    .i_arprot       (3'h0),
    .i_arqos        (ar.qos),
    .o_ar_desc_valid(desc_valid),
    .i_ar_desc_ready(desc_ready),
    .o_ar_desc_id   (desc_id),
    .o_ar_desc      (desc),
    .o_rd_req_valid (rd_valid),
    .i_rd_req_grant (rd_grant),
    .o_rd_req       (rd_req),
    .o_wr_req_valid (wr_valid),
    .i_wr_req_grant (wr_grant),
    .o_wr_req       (wr_req),
    .o_wr_data      (wr_data),
    .o_wr_mask      (wr_mask),
    .i_wq_line      (wq_line),
    .i_wq_pending   (wq_pending),
    .i_bank_open    (bank_open),
    .i_bank_row     (bank_row)
  );

  // arbiter under test, driven on its own by the arb test
  logic          [NUM_PORTS-1:0]                arb_rd_valid;
  tmc_line_req_t [NUM_PORTS-1:0]                arb_rd_req;
  logic          [NUM_PORTS-1:0]                arb_rd_grant;
  logic          [NUM_PORTS-1:0]                arb_wr_valid;
  tmc_line_req_t [NUM_PORTS-1:0]                arb_wr_req;
  logic          [NUM_PORTS-1:0][   LINE_W-1:0] arb_wr_data;
  logic          [NUM_PORTS-1:0][   MASK_W-1:0] arb_wr_mask;
  logic          [NUM_PORTS-1:0]                arb_wr_grant;
  logic          [   NUM_SC-1:0]                arb_slot_avail;
  logic          [   NUM_SC-1:0][ROB_IDX_W-1:0] arb_slot;
  logic          [NUM_PORTS-1:0][   NUM_SC-1:0] arb_quota_ok;
  logic          [   NUM_SC-1:0]                arb_alloc;
  logic          [   NUM_SC-1:0][   PORT_W-1:0] arb_alloc_port;
  logic          [   NUM_SC-1:0]                arb_rd_ins_valid;
  tmc_rd_ins_t   [   NUM_SC-1:0]                arb_rd_ins;
  logic          [   NUM_SC-1:0]                arb_rq_ready;
  logic          [   NUM_SC-1:0]                arb_wr_ins_valid;
  tmc_req_t      [   NUM_SC-1:0]                arb_wr_ins;
  logic          [   NUM_SC-1:0][   LINE_W-1:0] arb_wr_ins_data;
  logic          [   NUM_SC-1:0][   MASK_W-1:0] arb_wr_ins_mask;
  logic          [   NUM_SC-1:0]                arb_wr_ins_ready;
  int                                           arb_rd_last      [NUM_SC] [NUM_QOS];
  int                                           arb_wr_last      [NUM_SC] [NUM_QOS];
  logic                                         arb_hold;
  logic          [NUM_PORTS-1:0]                arb_rd_taken;
  logic          [NUM_PORTS-1:0]                arb_wr_taken;
  int                                           arb_rd_next      [NUM_SC];
  int                                           arb_wr_next      [NUM_SC];
  bit                                           arb_active;
  longint                                       arb_rd_inserts;
  longint                                       arb_wr_inserts;

  tmc_host_arb arb (
    .clk             (clk),
    .rst_n           (rst_n),
    .i_cfg           (cfg),
    .i_hold          (arb_hold),
    .i_rd_req_valid  (arb_rd_valid),
    .i_rd_req        (arb_rd_req),
    .o_rd_req_grant  (arb_rd_grant),
    .i_wr_req_valid  (arb_wr_valid),
    .i_wr_req        (arb_wr_req),
    .i_wr_data       (arb_wr_data),
    .i_wr_mask       (arb_wr_mask),
    .o_wr_req_grant  (arb_wr_grant),
    .i_rob_slot_avail(arb_slot_avail),
    .i_rob_slot      (arb_slot),
    .i_rob_quota_ok  (arb_quota_ok),
    .o_rob_alloc     (arb_alloc),
    .o_rob_alloc_port(arb_alloc_port),
    .o_rd_ins_valid  (arb_rd_ins_valid),
    .o_rd_ins        (arb_rd_ins),
    .i_rq_ready      (arb_rq_ready),
    .o_wr_ins_valid  (arb_wr_ins_valid),
    .o_wr_ins        (arb_wr_ins),
    .o_wr_ins_data   (arb_wr_ins_data),
    .o_wr_ins_mask   (arb_wr_ins_mask),
    .i_wr_ins_ready  (arb_wr_ins_ready)
  );

  // stimulus and expectations
  burst_t          ar_todo                 [$];
  burst_t          aw_todo                 [$];
  beat_t           w_todo                  [$];
  desc_t           desc_exp                [$];
  rline_t          rline_exp               [$];
  wline_t          wline_exp               [$];
  bresp_t          b_exp                   [$];
  int              wlines_left             [int];
  longint unsigned pool                    [$];
  longint unsigned capacity;
  int              serial;

  // knobs
  string           test_name;
  int              seed;
  int              num_bursts;
  int              grant_pct;
  int              ready_pct;
  int              b_ready_pct;
  int              valid_pct;
  int              table_pct;
  bit              narrow;
  bit              toggle_enable;

  // bookkeeping of the monitor
  longint          cycle;
  bit              ar_fired;
  bit              aw_fired;
  bit              w_fired;
  longint          checks;
  longint          n_rd_grant;
  longint          n_wr_grant;
  longint          n_ar_fire;
  longint          n_w_fire;
  longint          n_b;
  longint          first_ar_cycle;
  longint          last_rd_grant_cycle;
  longint          first_w_cycle;
  longint          last_w_cycle;
  longint          last_ar_cycle;
  longint          first_rd_valid_after_ar;
  bit              reset_active;

  task automatic fail(string msg);
    $display("TEST FAILED: %s (cycle %0d)", msg, cycle);
    $fatal(1);
  endtask

  function automatic burst_t mk_burst(int id, longint unsigned addr, int len, int size, int burst,
                                      int qos);
    burst_t b;
    b.id    = ID_W'(id);
    b.addr  = AXI_ADDR_W'(addr);
    b.len   = 8'(len);
    b.size  = 3'(size);
    b.burst = 2'(burst);
    b.qos   = 4'(qos);
    return b;
  endfunction

  // reference address map
  function automatic logic ref_bit(logic [LINE_ADDR_W-1:0] line, int sel);
    if (sel >= LINE_ADDR_W) begin
      return 1'b0;
    end
    return line[sel];
  endfunction

  function automatic logic ref_parity(logic [LINE_ADDR_W-1:0] line, logic [LINE_ADDR_W-1:0] mask);
    logic p;
    p = 1'b0;
    for (int i = 0; i < LINE_ADDR_W; i++) begin
      if (mask[i]) begin
        p = p ^ line[i];
      end
    end
    return p;
  endfunction

  function automatic tmc_line_req_t ref_map(logic [LINE_ADDR_W-1:0] line);
    tmc_line_req_t r;
    r                  = '0;
    r.sc               = ref_bit(line, int'(cfg.amap.sc_sel)) ^ ref_parity(line, cfg.amap.sc_xor);
    r.req.addr.rank[0] = ref_bit(line, int'(cfg.amap.rank_sel[0]));
    for (int i = 0; i < BG_W; i++) begin
      r.req.addr.bg[i] = ref_bit(line, int'(cfg.amap.bg_sel[i])) ^
        ref_parity(line, cfg.amap.bg_xor[i]);
    end
    for (int i = 0; i < BA_W; i++) begin
      r.req.addr.ba[i] = ref_bit(line, int'(cfg.amap.ba_sel[i])) ^
        ref_parity(line, cfg.amap.ba_xor[i]);
    end
    for (int i = 0; i < ROW_W; i++) begin
      r.req.addr.row[i] = ref_bit(line, int'(cfg.amap.row_sel[i]));
    end
    for (int i = 0; i < LCOL_W; i++) begin
      r.req.addr.col[i] = ref_bit(line, int'(cfg.amap.col_sel[i]));
    end
    r.req.line = line;
    r.req.port = PORT;
    return r;
  endfunction

  // lookups against the tables of the previous cycle
  function automatic tmc_line_req_t ref_lookup(logic [LINE_ADDR_W-1:0] line);
    tmc_line_req_t r;
    int            bank;
    r = ref_map(line);
    for (int e = 0; e < WQ_DEPTH; e++) begin
      if (prev_wq_pending[r.sc][e] && prev_wq_line[r.sc][e] == line) begin
        r.req.wq_hit = 1'b1;
        r.req.wq_idx = WQ_IDX_W'(e);
      end
    end
    bank          = {r.req.addr.rank, r.req.addr.bg, r.req.addr.ba};
    r.req.row_hit = prev_bank_open[r.sc][bank] && prev_bank_row[r.sc][bank] == r.req.addr.row;
    return r;
  endfunction

  // AXI address of beat n
  function automatic longint unsigned beat_addr(burst_t b, int n);
    longint unsigned nbytes;
    longint unsigned aligned;
    longint unsigned wsize;
    longint unsigned wbound;
    nbytes  = 64'd1 << b.size;
    aligned = (b.addr / nbytes) * nbytes;
    if (n == 0) begin
      return b.addr;
    end
    if (b.burst == AXI_BURST_WRAP) begin
      wsize  = nbytes * (b.len + 1);
      wbound = (b.addr / wsize) * wsize;
      return wbound + ((aligned - wbound + n * nbytes) % wsize);
    end
    return aligned + n * nbytes;
  endfunction

  function automatic void ref_lines(burst_t b, ref longint unsigned lines[$]);
    longint unsigned l;
    bit              seen;
    lines = {};
    for (int n = 0; n <= int'(b.len); n++) begin
      l    = beat_addr(b, n) >> 6;
      seen = 1'b0;
      foreach (lines[i]) begin
        if (lines[i] == l) begin
          seen = 1'b1;
        end
      end
      if (!seen) begin
        lines.push_back(l);
      end
    end
  endfunction

  function automatic logic [1:0] ref_resp(burst_t b, ref longint unsigned lines[$]);
    if (b.burst == AXI_BURST_FIXED || b.burst == AXI_BURST_RSVD) begin
      return AXI_RESP_SLVERR;
    end
    if (b.size > 3'd5) begin
      return AXI_RESP_SLVERR;
    end
    if (b.burst == AXI_BURST_WRAP
        && (!(b.len inside {8'd1, 8'd3, 8'd7, 8'd15}) || (b.addr % (64'd1 << b.size)) != 0)) begin
      return AXI_RESP_SLVERR;
    end
    if (lines.size() > MAX_LINES) begin
      return AXI_RESP_SLVERR;
    end
    foreach (lines[i]) begin
      if (lines[i] >= capacity) begin
        return AXI_RESP_DECERR;
      end
    end
    return AXI_RESP_OKAY;
  endfunction

  // queue a read burst and what it must produce
  task automatic add_read(burst_t b);
    longint unsigned       lines[$];
    desc_t                 d;
    logic            [1:0] resp;
    ref_lines(b, lines);
    resp          = ref_resp(b, lines);
    d.id          = b.id;
    d.desc.addr   = b.addr[11:0];
    d.desc.len    = b.len;
    d.desc.size   = b.size;
    d.desc.burst  = tmc_axi_burst_e'(b.burst);
    d.desc.nlines = (resp == AXI_RESP_OKAY) ? BLINES_W'(lines.size()) : '0;
    d.desc.resp   = tmc_axi_resp_e'(resp);
    ar_todo.push_back(b);
    desc_exp.push_back(d);
    if (resp == AXI_RESP_OKAY) begin
      foreach (lines[i]) begin
        rline_exp.push_back('{line: LINE_ADDR_W'(lines[i]), qos: cfg.qos_class[b.qos]});
      end
    end
  endtask

  // queue a write burst with its beats and the lines and B it must produce
  task automatic add_write(burst_t b, strb_mode_e mode);
    longint unsigned       lines    [$];
    logic            [1:0] resp;
    beat_t                 beats    [$];
    beat_t                 bt;
    wline_t                cur;
    wline_t                park;
    bit                    have;
    bit                    parked;
    bit                    revisit;
    int                    count;
    longint unsigned       a;
    longint unsigned       aligned;
    int                    lo;
    int                    hi;
    int                    byte_idx;

    for (int n = 0; n <= int'(b.len); n++) begin
      for (int k = 0; k < AXI_DATA_W / 32; k++) begin
        bt.data[32*k+:32] = $urandom();
      end
      case (mode)
        STRB_FULL: bt.strb = '1;
        STRB_NONE: bt.strb = '0;
        default:   bt.strb = ($urandom_range(3) == 0) ? {$urandom()} : '1;
      endcase
      bt.last = n == int'(b.len);
      beats.push_back(bt);
    end

    ref_lines(b, lines);
    resp = ref_resp(b, lines);
    serial++;
    aw_todo.push_back(b);
    foreach (beats[i]) begin
      w_todo.push_back(beats[i]);
    end
    b_exp.push_back('{id: b.id, resp: resp, serial: serial});
    count = 0;
    // A line that the burst comes back to (the first line of a WRAP that starts inside it) is
    // one request, made with the last beat.
    if (resp == AXI_RESP_OKAY) begin
      have   = 1'b0;
      parked = 1'b0;
      cur    = '0;
      for (int n = 0; n <= int'(b.len); n++) begin
        a = beat_addr(b, n);
        if (have && (a >> 6) != cur.line) begin
          revisit = 1'b0;
          for (int m = n; m <= int'(b.len); m++) begin
            revisit |= (beat_addr(b, m) >> 6) == cur.line;
          end
          if (revisit) begin
            park   = cur;
            parked = 1'b1;
          end else if (cur.mask != '0) begin
            wline_exp.push_back(cur);
            count++;
          end
          have = 1'b0;
        end
        if (!have) begin
          cur        = '0;
          cur.line   = LINE_ADDR_W'(a >> 6);
          cur.qos    = cfg.qos_class[b.qos];
          cur.serial = serial;
          have       = 1'b1;
          if (parked && park.line == cur.line) begin
            cur    = park;
            parked = 1'b0;
          end
        end
        aligned = (a / (64'd1 << b.size)) * (64'd1 << b.size);
        lo      = int'(a % HALF_BYTES);
        hi      = int'(aligned % HALF_BYTES) + (1 << b.size) - 1;
        for (int lane = lo; lane <= hi; lane++) begin
          if (beats[n].strb[lane]) begin
            byte_idx                = int'((a >> 5) & 1) * HALF_BYTES + lane;
            cur.mask[byte_idx]      = 1'b1;
            cur.data[8*byte_idx+:8] = beats[n].data[8*lane+:8];
          end
        end
      end
      if (have && cur.mask != '0) begin
        wline_exp.push_back(cur);
        count++;
      end
    end
    wlines_left[serial] = count;
  endtask

  // random burst, mostly near the bottom so that lines repeat, some near the capacity
  function automatic burst_t random_burst();
    burst_t b;
    int     kind;
    int     lines_max;
    b.id  = ID_W'($urandom());
    b.qos = 4'($urandom());
    kind  = $urandom_range(99);
    if (kind < 75) begin
      b.burst = AXI_BURST_INCR;
    end else if (kind < 92) begin
      b.burst = AXI_BURST_WRAP;
    end else if (kind < 98) begin
      b.burst = AXI_BURST_FIXED;
    end else begin
      b.burst = AXI_BURST_RSVD;
    end
    if ($urandom_range(199) == 0) begin
      b.size = 3'($urandom_range(7, 6));
    end else if (narrow || $urandom_range(3) == 0) begin
      b.size = 3'($urandom_range(5));
    end else begin
      b.size = 3'd5;
    end
    if (b.burst == AXI_BURST_WRAP && $urandom_range(19) != 0) begin
      b.len = 8'((2 << $urandom_range(3)) - 1);
    end else if ($urandom_range(9) == 0) begin
      b.len = 8'($urandom_range(255));
    end else begin
      b.len = 8'($urandom_range(15));
    end
    if ($urandom_range(19) == 0) begin
      b.addr = AXI_ADDR_W'(capacity * 64 - $urandom_range(1024));
    end else begin
      b.addr = AXI_ADDR_W'($urandom_range(256 * 64 - 1));
    end
    if (b.burst == AXI_BURST_WRAP && $urandom_range(19) != 0) begin
      b.addr = b.addr & ~AXI_ADDR_W'((1 << b.size) - 1);
    end
    // keep the line count legal in most bursts
    lines_max = (int'(b.len) + 1) << b.size;
    if (lines_max > 64 * MAX_LINES - 64 && $urandom_range(3) != 0) begin
      b.len = 8'(15);
    end
    return b;
  endfunction

  function automatic void add_pool(burst_t b);
    pool.push_back(b.addr >> 6);
    if (pool.size() > POOL_SIZE) begin
      void'(pool.pop_front());
    end
  endfunction

  task automatic add_random(int n);
    burst_t b;
    for (int i = 0; i < n; i++) begin
      b = random_burst();
      add_pool(b);
      if ($urandom_range(1)) begin
        add_read(b);
      end else begin
        add_write(b, STRB_RANDOM);
      end
    end
  endtask

  // random table contents, unique lines per subchannel
  task automatic update_tables();
    int                              s;
    int                              e;
    int                              bank;
    logic          [LINE_ADDR_W-1:0] line;
    tmc_line_req_t                   m;
    if ($urandom_range(99) < table_pct) begin
      s = $urandom_range(NUM_SC - 1);
      e = $urandom_range(WQ_DEPTH - 1);
      if (pool.size() > 0 && $urandom_range(3) != 0) begin
        line = LINE_ADDR_W'(pool[$urandom_range(pool.size()-1)] + $urandom_range(3));
        for (int i = 0; i < WQ_DEPTH; i++) begin
          if (wq_line[s][i] == line) begin
            wq_pending[s][i] = 1'b0;
          end
        end
        wq_line[s][e]    = line;
        wq_pending[s][e] = 1'b1;
      end else begin
        wq_pending[s][e] = 1'b0;
      end
    end
    if ($urandom_range(99) < table_pct && pool.size() > 0) begin
      line                  = LINE_ADDR_W'(pool[$urandom_range(pool.size()-1)] + $urandom_range(3));
      m                     = ref_map(line);
      bank                  = {m.req.addr.rank, m.req.addr.bg, m.req.addr.ba};
      bank_open[m.sc][bank] = $urandom_range(3) != 0;
      bank_row[m.sc][bank]  = ($urandom_range(3) != 0) ? m.req.addr.row : ROW_W'($urandom());
    end
  endtask

  task automatic random_config();
    cfg         = '0;
    cfg.port_en = '1;
    // some capacities on a 128-line boundary, the rest anywhere
    case ($urandom_range(
      3
    ))
      0: capacity = 64'h3000;
      1: capacity = 64'h2000 + 64'($urandom_range(31)) * 128;
      default: capacity = 64'h2000 + 64'($urandom_range(4095));
    endcase
    cfg.capacity_lines   = (LINE_ADDR_W + 1)'(capacity);
    cfg.amap.sc_sel      = LSEL_W'($urandom_range(8));
    cfg.amap.rank_sel[0] = LSEL_W'($urandom_range(40));
    for (int i = 0; i < BG_W; i++) begin
      cfg.amap.bg_sel[i] = LSEL_W'($urandom_range(12));
      cfg.amap.bg_xor[i] = {$urandom(), $urandom()};
    end
    for (int i = 0; i < BA_W; i++) begin
      cfg.amap.ba_sel[i] = LSEL_W'($urandom_range(12));
      cfg.amap.ba_xor[i] = {$urandom(), $urandom()};
    end
    for (int i = 0; i < ROW_W; i++) begin
      cfg.amap.row_sel[i] = LSEL_W'($urandom_range(63));
    end
    for (int i = 0; i < LCOL_W; i++) begin
      cfg.amap.col_sel[i] = LSEL_W'($urandom_range(63));
    end
    cfg.amap.sc_xor = {$urandom(), $urandom()};
    for (int q = 0; q < 16; q++) begin
      cfg.qos_class[q] = QOS_W'($urandom());
    end
  endtask

  task automatic clear_all();
    ar_todo.delete();
    aw_todo.delete();
    w_todo.delete();
    desc_exp.delete();
    rline_exp.delete();
    wline_exp.delete();
    b_exp.delete();
    wlines_left.delete();
  endtask

  function automatic bit drained();
    return ar_todo.size() == 0 && aw_todo.size() == 0 && w_todo.size() == 0
        && desc_exp.size() == 0 && rline_exp.size() == 0 && wline_exp.size() == 0
        && b_exp.size() == 0 && !arvalid && !awvalid && !wvalid;
  endfunction

  task automatic wait_drained(longint max_cycles);
    longint start;
    start = cycle;
    while (!drained()) begin
      @(posedge clk);
      if (cycle - start > max_cycles) begin
        fail($sformatf(
             "not drained: ar %0d aw %0d w %0d desc %0d rlines %0d wlines %0d b %0d",
             ar_todo.size(),
             aw_todo.size(),
             w_todo.size(),
             desc_exp.size(),
             rline_exp.size(),
             wline_exp.size(),
             b_exp.size()
             ));
      end
    end
    // nothing more may come out
    repeat (20) begin
      @(posedge clk);
      if (rd_valid || wr_valid || bvalid || desc_valid) begin
        fail("output after every expected transfer was seen");
      end
    end
  endtask

  // clock
  initial begin
    clk = 1'b0;
    forever #2 clk = ~clk;
  end

  // monitors and checks
  always @(posedge clk) begin
    tmc_line_req_t exp_req;
    desc_t         d;
    rline_t        rl;
    wline_t        wl;
    bresp_t        br;
    cycle++;
    ar_fired = 1'b0;
    aw_fired = 1'b0;
    w_fired  = 1'b0;
    if (!rst_n) begin
      if (arready || awready || wready) begin
        fail("ready in reset");
      end
      if (reset_active && (rd_valid || wr_valid || bvalid || desc_valid)) begin
        fail("valid after a reset edge");
      end
      reset_active = 1'b1;
    end else begin
      reset_active = 1'b0;
      if (!cfg.port_en[PORT] && (arready || awready)) begin
        fail("address ready while the port is disabled");
      end
      ar_fired = arvalid && arready;
      aw_fired = awvalid && awready;
      w_fired  = wvalid && wready;
      if (ar_fired) begin
        n_ar_fire++;
        last_ar_cycle = cycle;
        if (first_ar_cycle < 0) begin
          first_ar_cycle = cycle;
        end
      end
      if (w_fired) begin
        n_w_fire++;
        last_w_cycle = cycle;
        if (first_w_cycle < 0) begin
          first_w_cycle = cycle;
        end
      end

      // descriptors in AR order
      if (desc_valid && desc_ready) begin
        if (desc_exp.size() == 0) begin
          fail("unexpected descriptor");
        end
        d = desc_exp.pop_front();
        if (desc_id !== d.id || desc !== d.desc) begin
          fail($sformatf("descriptor id %0h %p, expected id %0h %p", desc_id, desc, d.id, d.desc));
        end
        checks++;
      end

      // read lines, lookups every cycle
      if (rd_valid) begin
        if (first_rd_valid_after_ar < 0) begin
          first_rd_valid_after_ar = cycle;
        end
        exp_req         = ref_lookup(rd_req.req.line);
        exp_req.req.qos = rd_req.req.qos;
        if (rd_req !== exp_req) begin
          fail($sformatf("read request %p, expected %p", rd_req, exp_req));
        end
        checks++;
      end
      if (rd_valid && rd_grant) begin
        if (rline_exp.size() == 0) begin
          fail("unexpected read line");
        end
        rl = rline_exp.pop_front();
        if (rd_req.req.line !== rl.line || rd_req.req.qos !== rl.qos) begin
          fail($sformatf(
               "read line %0h qos %0d, expected %0h qos %0d",
               rd_req.req.line,
               rd_req.req.qos,
               rl.line,
               rl.qos
               ));
        end
        n_rd_grant++;
        last_rd_grant_cycle = cycle;
      end

      // write lines
      if (wr_valid) begin
        exp_req         = ref_lookup(wr_req.req.line);
        exp_req.req.qos = wr_req.req.qos;
        if (wr_req !== exp_req) begin
          fail($sformatf("write request %p, expected %p", wr_req, exp_req));
        end
        checks++;
      end
      if (wr_valid && wr_grant) begin
        if (wline_exp.size() == 0) begin
          fail("unexpected write line");
        end
        wl = wline_exp.pop_front();
        if (wr_req.req.line !== wl.line || wr_req.req.qos !== wl.qos || wr_mask !== wl.mask) begin
          fail($sformatf(
               "write line %0h qos %0d mask %0h, expected %0h qos %0d mask %0h",
               wr_req.req.line,
               wr_req.req.qos,
               wr_mask,
               wl.line,
               wl.qos,
               wl.mask
               ));
        end
        for (int i = 0; i < MASK_W; i++) begin
          if (wl.mask[i] && wr_data[8*i+:8] !== wl.data[8*i+:8]) begin
            fail($sformatf(
                 "write line %0h byte %0d is %0h, expected %0h",
                 wl.line,
                 i,
                 wr_data[8*i+:8],
                 wl.data[8*i+:8]
                 ));
          end
        end
        wlines_left[int'(wl.serial)]--;
        n_wr_grant++;
      end

      // B in AW order, after every line of its burst
      if (bvalid && bready) begin
        if (b_exp.size() == 0) begin
          fail("unexpected B");
        end
        br = b_exp.pop_front();
        if (bid !== br.id || bresp !== br.resp) begin
          fail($sformatf("B id %0h resp %0d, expected id %0h resp %0d", bid, bresp, br.id, br.resp
               ));
        end
        if (wlines_left[int'(br.serial)] != 0) begin
          fail($sformatf("B before %0d lines of its burst", wlines_left[int'(br.serial)]));
        end
        n_b++;
        checks++;
      end
    end
    if (rst_n && arb_active) begin
      arb_check();
    end
    prev_wq_line    = wq_line;
    prev_wq_pending = wq_pending;
    prev_bank_open  = bank_open;
    prev_bank_row   = bank_row;
  end

  // drivers, half a cycle after the edge
  always @(negedge clk) begin
    if (!rst_n) begin
      arvalid    = 1'b0;
      awvalid    = 1'b0;
      wvalid     = 1'b0;
      bready     = 1'b0;
      desc_ready = 1'b0;
      rd_grant   = 1'b0;
      wr_grant   = 1'b0;
    end else begin
      if (!arvalid || ar_fired) begin
        arvalid = 1'b0;
        if (ar_todo.size() > 0 && $urandom_range(99) < valid_pct) begin
          ar      = ar_todo.pop_front();
          arvalid = 1'b1;
        end
      end
      if (!awvalid || aw_fired) begin
        awvalid = 1'b0;
        if (aw_todo.size() > 0 && $urandom_range(99) < valid_pct) begin
          aw      = aw_todo.pop_front();
          awvalid = 1'b1;
        end
      end
      if (!wvalid || w_fired) begin
        wvalid = 1'b0;
        if (w_todo.size() > 0 && $urandom_range(99) < valid_pct) begin
          w      = w_todo.pop_front();
          wvalid = 1'b1;
        end
      end
      bready     = $urandom_range(99) < b_ready_pct;
      desc_ready = $urandom_range(99) < ready_pct;
      rd_grant   = rd_valid && $urandom_range(99) < grant_pct;
      wr_grant   = wr_valid && $urandom_range(99) < grant_pct;
      update_tables();
      if (arb_active) begin
        arb_drive();
      end
      if (toggle_enable && $urandom_range(99) < 3) begin
        cfg.port_en[PORT] = !cfg.port_en[PORT];
      end
    end
  end

  // watchdog
  initial begin
    #(4 * 400000);
    fail("watchdog");
  end


  // expected winner: top class among the candidates, then the first port after the class pointer
  function automatic int arb_pick(logic [NUM_PORTS-1:0] cand, int qos[NUM_PORTS],
                                  int last[NUM_QOS]);
    int top;
    int p;
    top = -1;
    for (int i = 0; i < NUM_PORTS; i++) begin
      if (cand[i] && qos[i] > top) begin
        top = qos[i];
      end
    end
    if (top < 0) begin
      return -1;
    end
    for (int k = 1; k <= NUM_PORTS; k++) begin
      p = (last[top] + k) % NUM_PORTS;
      if (cand[p] && qos[p] == top) begin
        return p;
      end
    end
    return -1;
  endfunction

  // random requests and queue state each cycle; a request stays until it is granted
  task automatic arb_drive();
    arb_hold = $urandom_range(99) < 10;
    for (int p = 0; p < NUM_PORTS; p++) begin
      if (!arb_rd_valid[p] || arb_rd_taken[p]) begin
        arb_rd_valid[p]        = $urandom_range(99) < valid_pct;
        arb_rd_req[p]          = '0;
        arb_rd_req[p].sc       = 1'($urandom());
        arb_rd_req[p].req.port = PORT_W'(p);
        arb_rd_req[p].req.qos  = ($urandom_range(2) == 0) ? QOS_W'($urandom()) : '0;
        arb_rd_req[p].req.line = {$urandom(), 2'(p)};
      end
      if (!arb_wr_valid[p] || arb_wr_taken[p]) begin
        arb_wr_valid[p]        = $urandom_range(99) < valid_pct;
        arb_wr_req[p]          = '0;
        arb_wr_req[p].sc       = 1'($urandom());
        arb_wr_req[p].req.port = PORT_W'(p);
        arb_wr_req[p].req.qos  = ($urandom_range(2) == 0) ? QOS_W'($urandom()) : '0;
        arb_wr_req[p].req.line = {$urandom(), 2'(p)};
        for (int k = 0; k < LINE_W / 32; k++) begin
          arb_wr_data[p][32*k+:32] = $urandom();
        end
        arb_wr_mask[p] = {$urandom(), $urandom()};
      end
      // lookups are redone every cycle while a request waits
      arb_rd_req[p].req.wq_hit  = 1'($urandom());
      arb_wr_req[p].req.row_hit = 1'($urandom());
      for (int s = 0; s < NUM_SC; s++) begin
        arb_quota_ok[p][s] = $urandom_range(99) < ready_pct;
      end
    end
    for (int s = 0; s < NUM_SC; s++) begin
      arb_rq_ready[s]     = $urandom_range(99) < ready_pct;
      arb_slot_avail[s]   = $urandom_range(99) < ready_pct;
      arb_slot[s]         = ROB_IDX_W'($urandom());
      arb_wr_ins_ready[s] = $urandom_range(99) < ready_pct;
    end
  endtask

  // Compare this cycle's inserts with the winners the model picked in the previous cycle, then
  // pick the next ones. A port presented in this cycle is not a candidate.
  task automatic arb_check();
    logic [NUM_PORTS-1:0] rd_cand;
    logic [NUM_PORTS-1:0] wr_cand;
    logic [NUM_PORTS-1:0] rd_shown;
    logic [NUM_PORTS-1:0] wr_shown;
    logic [NUM_PORTS-1:0] exp_rd_grant;
    logic [NUM_PORTS-1:0] exp_wr_grant;
    int                   rd_qos       [NUM_PORTS];
    int                   wr_qos       [NUM_PORTS];
    int                   rw;
    int                   ww;
    bit                   rd_ok;
    exp_rd_grant = '0;
    exp_wr_grant = '0;
    rd_shown     = '0;
    wr_shown     = '0;
    for (int p = 0; p < NUM_PORTS; p++) begin
      rd_qos[p] = int'(arb_rd_req[p].req.qos);
      wr_qos[p] = int'(arb_wr_req[p].req.qos);
    end
    for (int s = 0; s < NUM_SC; s++) begin
      rw = arb_rd_next[s];
      ww = arb_wr_next[s];
      if (rw >= 0) rd_shown[rw] = 1'b1;
      if (ww >= 0) wr_shown[ww] = 1'b1;
      rd_ok = rw >= 0 && !arb_hold && arb_rq_ready[s] && arb_slot_avail[s] && arb_quota_ok[rw][s];
      if (arb_rd_ins_valid[s] !== rd_ok || arb_alloc[s] !== rd_ok) begin
        fail($sformatf(
             "subchannel %0d read insert %0b, expected port %0d (%0b)",
             s,
             arb_rd_ins_valid[s],
             rw,
             rd_ok
             ));
      end
      if (rd_ok) begin
        if (arb_rd_ins[s].req !== arb_rd_req[rw].req || arb_rd_ins[s].slot !== arb_slot[s]
            || arb_alloc_port[s] !== PORT_W'(rw)) begin
          fail($sformatf("subchannel %0d read insert is not port %0d's request", s, rw));
        end
        exp_rd_grant[rw] = 1'b1;
        arb_rd_inserts++;
      end
      if (arb_wr_ins_valid[s] !== (ww >= 0 && !arb_hold)) begin
        fail($sformatf(
             "subchannel %0d write insert %0b, expected port %0d", s, arb_wr_ins_valid[s], ww));
      end
      if (ww >= 0 && !arb_hold) begin
        if (arb_wr_ins[s] !== arb_wr_req[ww].req || arb_wr_ins_data[s] !== arb_wr_data[ww]
            || arb_wr_ins_mask[s] !== arb_wr_mask[ww]) begin
          fail($sformatf("subchannel %0d write insert is not port %0d's request", s, ww));
        end
        exp_wr_grant[ww] = arb_wr_ins_ready[s];
        arb_wr_inserts += longint'(arb_wr_ins_ready[s]);
      end
    end
    if (arb_rd_grant !== exp_rd_grant || arb_wr_grant !== exp_wr_grant) begin
      fail($sformatf(
           "grants rd %b wr %b, expected rd %b wr %b",
           arb_rd_grant,
           arb_wr_grant,
           exp_rd_grant,
           exp_wr_grant
           ));
    end
    arb_rd_taken = exp_rd_grant;
    arb_wr_taken = exp_wr_grant;

    // next winners
    for (int s = 0; s < NUM_SC; s++) begin
      for (int p = 0; p < NUM_PORTS; p++) begin
        rd_cand[p] = arb_rd_valid[p] && !rd_shown[p] && arb_rd_req[p].sc == 1'(s)
            && arb_rq_ready[s] && arb_slot_avail[s] && arb_quota_ok[p][s];
        wr_cand[p] = arb_wr_valid[p] && !wr_shown[p] && arb_wr_req[p].sc == 1'(s);
      end
      rw             = arb_pick(rd_cand, rd_qos, arb_rd_last[s]);
      ww             = arb_pick(wr_cand, wr_qos, arb_wr_last[s]);
      arb_rd_next[s] = rw;
      arb_wr_next[s] = ww;
      if (rw >= 0) arb_rd_last[s][rd_qos[rw]] = rw;
      if (ww >= 0) arb_wr_last[s][wr_qos[ww]] = ww;
    end
    checks++;
  endtask

  task automatic run_arb();
    arb_active = 1'b1;
    repeat (20000) @(posedge clk);
    arb_active = 1'b0;
    $display("arbiter: %0d read and %0d write inserts", arb_rd_inserts, arb_wr_inserts);
    if (arb_rd_inserts == 0 || arb_wr_inserts == 0) begin
      fail("arbiter made no insert");
    end
  endtask

  // directed bursts, each sent as a read and as a write
  task automatic run_directed();
    burst_t          list      [$];
    burst_t          b;
    longint unsigned last_line;
    // the capacity ends late in a 128-line group, so bursts from below it carry out of the group
    capacity           = 64'h2064;
    cfg.capacity_lines = (LINE_ADDR_W + 1)'(capacity);
    last_line          = capacity - 1;
    list.push_back(mk_burst(1, 40'h1000, 1, 5, AXI_BURST_INCR, 0));
    list.push_back(mk_burst(2, 40'h1020, 3, 5, AXI_BURST_INCR, 1));
    list.push_back(mk_burst(3, 40'h2003, 20, 2, AXI_BURST_INCR, 2));
    list.push_back(mk_burst(4, 40'h3010, 255, 0, AXI_BURST_INCR, 3));
    list.push_back(mk_burst(5, 40'h4020, 3, 5, AXI_BURST_WRAP, 4));
    list.push_back(mk_burst(6, 40'h5018, 7, 3, AXI_BURST_WRAP, 5));
    list.push_back(mk_burst(7, 40'h6060, 15, 5, AXI_BURST_WRAP, 6));
    list.push_back(mk_burst(8, 40'h7008, 3, 2, AXI_BURST_WRAP, 7));
    list.push_back(mk_burst(9, 40'h8000, 3, 5, AXI_BURST_FIXED, 8));
    list.push_back(mk_burst(10, 40'h9000, 2, 5, AXI_BURST_WRAP, 9));
    list.push_back(mk_burst(11, 40'h5004, 3, 3, AXI_BURST_WRAP, 10));
    list.push_back(mk_burst(12, 40'ha000, 1, 6, AXI_BURST_INCR, 11));
    list.push_back(mk_burst(13, AXI_ADDR_W'(last_line * 64 + 32), 1, 5, AXI_BURST_INCR, 12));
    list.push_back(mk_burst(14, AXI_ADDR_W'(last_line * 64), 1, 5, AXI_BURST_INCR, 13));
    list.push_back(mk_burst(15, 40'hfe0, 3, 5, AXI_BURST_INCR, 14));
    // last line exactly below and at the capacity, from a line group below it, and from inside
    // the capacity's own group across into the next one
    list.push_back(mk_burst(7, (last_line - 4) * 64, 127, 5, AXI_BURST_INCR, 7));
    list.push_back(mk_burst(8, (last_line - 120) * 64, 127, 5, AXI_BURST_INCR, 8));
    list.push_back(mk_burst(1, (last_line - 40) * 64, 81, 5, AXI_BURST_INCR, 1));
    list.push_back(mk_burst(2, (last_line - 40) * 64 + 8, 81, 5, AXI_BURST_INCR, 2));
    list.push_back(mk_burst(3, (last_line - 63) * 64, 127, 5, AXI_BURST_INCR, 3));
    list.push_back(mk_burst(4, (last_line - 62) * 64, 127, 5, AXI_BURST_INCR, 4));
    list.push_back(mk_burst(5, (last_line & ~64'h7) * 64 + 64, 15, 5, AXI_BURST_WRAP, 5));
    list.push_back(mk_burst(6, (last_line & ~64'h7) * 64 - 64, 15, 5, AXI_BURST_WRAP, 6));
    list.push_back(mk_burst(0, 40'h0, 255, 5, AXI_BURST_INCR, 15));
    list.push_back(mk_burst(1, 40'h20, 251, 5, AXI_BURST_INCR, 0));
    list.push_back(mk_burst(2, 40'h20, 127, 5, AXI_BURST_INCR, 1));
    list.push_back(mk_burst(3, 40'h1000, 127, 5, AXI_BURST_INCR, 2));
    list.push_back(mk_burst(4, 40'h1001, 127, 5, AXI_BURST_INCR, 3));
    list.push_back(mk_burst(2, 40'hff_ffff_ffc0, 0, 5, AXI_BURST_INCR, 1));
    list.push_back(mk_burst(3, 40'h7f, 1, 1, AXI_BURST_INCR, 2));
    list.push_back(mk_burst(4, 40'h3c0, 0, 5, AXI_BURST_RSVD, 3));
    foreach (list[i]) begin
      add_pool(list[i]);
      add_read(list[i]);
      add_write(list[i], STRB_FULL);
    end
    // a write that enables no byte gets B and no line
    b = mk_burst(5, 40'hb000, 1, 5, AXI_BURST_INCR, 4);
    add_write(b, STRB_NONE);
    b = mk_burst(6, 40'hb040, 7, 4, AXI_BURST_INCR, 5);
    add_write(b, STRB_RANDOM);
    wait_drained(50000);
  endtask

  // WRAP bursts over two to eight lines that start inside a line and come back to it, at every
  // start beat, with random strobes
  task automatic run_wrap_back();
    burst_t b;
    int     id;
    id = 0;
    for (int size = 3; size <= 5; size++) begin
      for (int len = 1; len <= 15; len = 2 * len + 1) begin
        int wrap_bytes = (len + 1) << size;
        if (wrap_bytes <= 64) begin
          continue;
        end
        for (int start = 1; start < 64 >> size; start++) begin
          b = mk_burst(id % 16, 40'h2_0000 + id * 40'h400 + (start << size), len, size,
                       AXI_BURST_WRAP, id % 16);
          add_pool(b);
          add_write(b, STRB_RANDOM);
          id++;
        end
      end
    end
    wait_drained(100000);
  endtask

  // rates and latency with no backpressure
  task automatic run_throughput();
    burst_t b;
    longint cycles;
    grant_pct   = 100;
    ready_pct   = 100;
    b_ready_pct = 100;
    valid_pct   = 100;

    // idle latency: AR handshake to the offered line
    repeat (5) @(posedge clk);
    b                       = mk_burst(1, 40'h40, 0, 5, AXI_BURST_INCR, 0);
    first_rd_valid_after_ar = -1;
    first_ar_cycle          = -1;
    add_read(b);
    wait_drained(1000);
    cycles = first_rd_valid_after_ar - first_ar_cycle;
    $display("AR handshake to offered line: %0d cycles", cycles);
    if (cycles != 2) begin
      fail($sformatf("AR to line request took %0d cycles", cycles));
    end

    // one single-line read burst per cycle
    first_ar_cycle = -1;
    n_rd_grant     = 0;
    for (int i = 0; i < 256; i++) begin
      add_read(mk_burst(ID_W'(i), AXI_ADDR_W'(i * 64), 0, 5, AXI_BURST_INCR, 0));
    end
    wait_drained(5000);
    cycles = last_rd_grant_cycle - first_ar_cycle;
    $display("256 single-line reads: %0d cycles", cycles);
    if (n_rd_grant != 256 || cycles > 256 + 4) begin
      fail($sformatf("read split rate: %0d lines in %0d cycles", n_rd_grant, cycles));
    end

    // four-line read bursts
    first_ar_cycle = -1;
    n_rd_grant     = 0;
    for (int i = 0; i < 64; i++) begin
      add_read(mk_burst(ID_W'(i), AXI_ADDR_W'(i * 256), 7, 5, AXI_BURST_INCR, 0));
    end
    wait_drained(5000);
    cycles = last_rd_grant_cycle - first_ar_cycle;
    $display("64 four-line reads: %0d cycles", cycles);
    if (n_rd_grant != 256 || cycles > 256 + 4) begin
      fail($sformatf("read split rate: %0d lines in %0d cycles", n_rd_grant, cycles));
    end

    // single-beat writes, one line each
    first_w_cycle = -1;
    n_w_fire      = 0;
    for (int i = 0; i < 256; i++) begin
      add_write(mk_burst(ID_W'(i), AXI_ADDR_W'(i * 64), 0, 5, AXI_BURST_INCR, 0), STRB_FULL);
    end
    wait_drained(5000);
    cycles = last_w_cycle - first_w_cycle + 1;
    $display("256 single-beat writes: %0d cycles", cycles);
    if (n_w_fire != 256 || cycles > 256 + 2) begin
      fail($sformatf("W rate: %0d beats in %0d cycles", n_w_fire, cycles));
    end

    // eight-beat writes
    first_w_cycle = -1;
    n_w_fire      = 0;
    for (int i = 0; i < 64; i++) begin
      add_write(mk_burst(ID_W'(i), AXI_ADDR_W'(i * 256), 7, 5, AXI_BURST_INCR, 0), STRB_FULL);
    end
    wait_drained(5000);
    cycles = last_w_cycle - first_w_cycle + 1;
    $display("64 eight-beat writes: %0d cycles", cycles);
    if (n_w_fire != 512 || cycles > 512 + 2) begin
      fail($sformatf("W rate: %0d beats in %0d cycles", n_w_fire, cycles));
    end
  endtask

  // reset in the middle of traffic, then traffic from the first cycle after it
  task automatic run_reset();
    for (int round = 0; round < 4; round++) begin
      add_random(num_bursts / 4);
      repeat ($urandom_range(400, 50)) @(posedge clk);
      #1;
      rst_n = 1'b0;
      clear_all();
      repeat ($urandom_range(4, 1)) @(posedge clk);
      // traffic is waiting when reset ends
      add_random(4);
      #1;
      rst_n = 1'b1;
    end
    add_random(num_bursts / 4);
    wait_drained(200000);
  endtask

  initial begin
    if (!$value$plusargs("test=%s", test_name)) begin
      test_name = "random";
    end
    if (!$value$plusargs("seed=%d", seed)) begin
      seed = 1;
    end
    if (!$value$plusargs("bursts=%d", num_bursts)) begin
      num_bursts = 400;
    end
    if (!$value$plusargs("grant_pct=%d", grant_pct)) begin
      grant_pct = 70;
    end
    if (!$value$plusargs("ready_pct=%d", ready_pct)) begin
      ready_pct = 70;
    end
    if (!$value$plusargs("b_ready_pct=%d", b_ready_pct)) begin
      b_ready_pct = ready_pct;
    end
    if (!$value$plusargs("valid_pct=%d", valid_pct)) begin
      valid_pct = 80;
    end
    if (!$value$plusargs("table_pct=%d", table_pct)) begin
      table_pct = 40;
    end
    if (!$value$plusargs("narrow=%d", narrow)) begin
      narrow = 1'b0;
    end
    void'($urandom(seed));
    cycle                   = 0;
    serial                  = 0;
    checks                  = 0;
    first_ar_cycle          = -1;
    first_w_cycle           = -1;
    first_rd_valid_after_ar = -1;
    toggle_enable           = 1'b0;
    reset_active            = 1'b0;
    ar_fired                = 1'b0;
    aw_fired                = 1'b0;
    w_fired                 = 1'b0;
    arvalid                 = 1'b0;
    awvalid                 = 1'b0;
    wvalid                  = 1'b0;
    ar                      = '0;
    aw                      = '0;
    w                       = '0;
    wq_line                 = '0;
    wq_pending              = '0;
    bank_open               = '0;
    bank_row                = '0;
    arb_active              = 1'b0;
    arb_rd_inserts          = 0;
    arb_wr_inserts          = 0;
    arb_rd_valid            = '0;
    arb_wr_valid            = '0;
    arb_rd_req              = '0;
    arb_wr_req              = '0;
    arb_wr_data             = '0;
    arb_wr_mask             = '0;
    arb_slot_avail          = '0;
    arb_slot                = '0;
    arb_quota_ok            = '0;
    arb_rq_ready            = '0;
    arb_wr_ins_ready        = '0;
    arb_hold                = 1'b0;
    arb_rd_taken            = '0;
    arb_wr_taken            = '0;
    for (int s = 0; s < NUM_SC; s++) begin
      arb_rd_next[s] = -1;
      arb_wr_next[s] = -1;
      for (int q = 0; q < NUM_QOS; q++) begin
        arb_rd_last[s][q] = 0;
        arb_wr_last[s][q] = 0;
      end
    end
    random_config();
    rst_n = 1'b0;
    repeat (4) @(posedge clk);
    #1;
    rst_n = 1'b1;

    if (test_name == "directed") begin
      run_directed();
    end else if (test_name == "wrap_back") begin
      run_wrap_back();
    end else if (test_name == "throughput") begin
      run_throughput();
    end else if (test_name == "disable") begin
      toggle_enable = 1'b1;
      add_random(num_bursts);
      while (ar_todo.size() != 0 || aw_todo.size() != 0) begin
        @(posedge clk);
      end
      toggle_enable     = 1'b0;
      cfg.port_en[PORT] = 1'b1;
      wait_drained(100000);
    end else if (test_name == "arb") begin
      run_arb();
    end else if (test_name == "reset") begin
      run_reset();
    end else begin
      add_random(num_bursts);
      wait_drained(200000);
    end

    if (checks == 0) begin
      fail("nothing was checked");
    end
    $display("%0d checks, %0d read lines, %0d write lines, %0d B", checks, n_rd_grant, n_wr_grant,
             n_b);
    $display("TEST PASSED");
    $finish;
  end

endmodule
