// Reorder buffer unit testbench
module tb_rob;

  import tmc_pkg::*;
  import tb_rob_pkg::*;

  localparam int ID_W = 8;
  localparam int NUM_IDS = 1 << ID_W;

  // outstanding bursts per port, as the interface specifies them
  localparam int TABLE_BURSTS = 64;

  logic                                         clk;
  logic                                         rst_n;
  tmc_cfg_t                                     cfg;
  logic         [NUM_PORTS-1:0]                 ar_desc_valid;
  logic         [NUM_PORTS-1:0]                 ar_desc_ready;
  logic         [NUM_PORTS-1:0][      ID_W-1:0] ar_desc_id;
  tmc_ar_desc_t [NUM_PORTS-1:0]                 ar_desc;
  logic         [   NUM_SC-1:0]                 slot_avail;
  logic         [   NUM_SC-1:0][ ROB_IDX_W-1:0] slot;
  logic         [NUM_PORTS-1:0][    NUM_SC-1:0] quota_ok;
  logic         [   NUM_SC-1:0]                 alloc;
  logic         [   NUM_SC-1:0][    PORT_W-1:0] alloc_port;
  logic         [   NUM_SC-1:0]                 hint_valid;
  logic         [   NUM_SC-1:0][ ROB_IDX_W-1:0] hint_slot;
  logic         [   NUM_SC-1:0]                 ret_valid;
  logic         [   NUM_SC-1:0][ ROB_IDX_W-1:0] ret_slot;
  logic         [   NUM_SC-1:0][    LINE_W-1:0] ret_data;
  logic         [   NUM_SC-1:0]                 ret_err;
  logic         [   NUM_SC-1:0]                 fwd_valid;
  logic         [   NUM_SC-1:0][ ROB_IDX_W-1:0] fwd_slot;
  logic         [   NUM_SC-1:0][    LINE_W-1:0] fwd_data;
  logic         [   NUM_SC-1:0]                 fwd_credit;
  logic         [   NUM_SC-1:0]                 err_valid;
  logic         [   NUM_SC-1:0][ ROB_IDX_W-1:0] err_slot;
  logic         [   NUM_SC-1:0]                 err_ready;
  logic         [NUM_PORTS-1:0]                 rvalid;
  logic         [NUM_PORTS-1:0]                 rready;
  logic         [NUM_PORTS-1:0][      ID_W-1:0] rid;
  logic         [NUM_PORTS-1:0][AXI_DATA_W-1:0] rdata;
  logic         [NUM_PORTS-1:0][           1:0] rresp;
  logic         [NUM_PORTS-1:0]                 rlast;

  tmc_rob #(
    .ID_W(ID_W)
  ) dut (
    .clk            (clk),
    .rst_n          (rst_n),
    .i_cfg          (cfg),
    .i_ar_desc_valid(ar_desc_valid),
    .o_ar_desc_ready(ar_desc_ready),
    .i_ar_desc_id   (ar_desc_id),
    .i_ar_desc      (ar_desc),
    .o_slot_avail   (slot_avail),
    .o_slot         (slot),
    .o_quota_ok     (quota_ok),
    .i_alloc        (alloc),
    .i_alloc_port   (alloc_port),
    .i_hint_valid   (hint_valid),
    .i_hint_slot    (hint_slot),
    .i_ret_valid    (ret_valid),
    .i_ret_slot     (ret_slot),
    .i_ret_data     (ret_data),
    .i_ret_err      (ret_err),
    .i_fwd_valid    (fwd_valid),
    .i_fwd_slot     (fwd_slot),
    .i_fwd_data     (fwd_data),
    .o_fwd_credit   (fwd_credit),
    .i_err_valid    (err_valid),
    .i_err_slot     (err_slot),
    .o_err_ready    (err_ready),
    .o_rvalid       (rvalid),
    .i_rready       (rready),
    .o_rid          (rid),
    .o_rdata        (rdata),
    .o_rresp        (rresp),
    .o_rlast        (rlast)
  );

  // settings
  string      test_name;
  int         seed;
  int         bursts_per_port;
  int         pct_wrap;
  int         pct_narrow;
  int         pct_err_burst;
  int         pct_fwd;
  int         pct_err_line;
  int         pct_ret_err;
  int         pct_long;
  int         pct_alloc;
  int         pct_ar;
  int         delay_min;
  int         delay_max;
  int         num_ids;
  int         alternate_banks;
  int         bp_pct          [NUM_PORTS];
  int         bp_long_max     [NUM_PORTS];
  longint     watchdog_limit;
  longint     cycle_limit;

  // model state
  longint     cycle;
  longint     last_progress;
  bit         traffic_on;
  int         serial;
  int         to_push         [NUM_PORTS];
  int         done_bursts     [NUM_PORTS];
  int         total_bursts    [NUM_PORTS];
  longint     beats           [NUM_PORTS];
  tb_burst    ar_cur          [NUM_PORTS];
  tb_line_req line_q          [NUM_PORTS] [      $];
  tb_burst    expect_q        [NUM_PORTS] [NUM_IDS] [$];
  tb_burst    r_cur           [NUM_PORTS];
  int         stall_left      [NUM_PORTS];
  bit         port_hold       [NUM_PORTS];
  tb_pending  pend            [   NUM_SC] [      $];
  tb_pending  ret_next        [   NUM_SC];
  tb_pending  err_cur         [   NUM_SC];
  int         credits         [   NUM_SC];
  int         bank_bias;
  longint     alloc_seq;

  // directed test hooks
  longint     ret_cycle_log   [        $];
  longint     beat_log        [        $];
  bit         log_latency;
  bit         ordered_returns;
  int         ret_budget;

  function automatic int rnd(int n);
    return (n <= 1) ? 0 : int'($urandom_range(n - 1, 0));
  endfunction

  function automatic bit chance(int pct);
    return rnd(100) < pct;
  endfunction

  function automatic logic [LINE_W-1:0] rand_line();
    logic [LINE_W-1:0] d;
    for (int i = 0; i < LINE_W / 32; i++) begin
      d[i*32+:32] = $urandom();
    end
    return d;
  endfunction

  function automatic void fail(string reason);
    $display("TEST FAILED: %s (cycle %0d)", reason, cycle);
    $fatal(1, reason);
  endfunction

  // burst generation
  function automatic tb_burst new_burst(int port);
    tb_burst b = new();
    b.port   = port;
    b.id     = rnd(num_ids);
    b.serial = serial++;
    b.resp   = AXI_RESP_OKAY;
    b.wrap   = 1'b0;
    if (chance(pct_err_burst)) begin
      b.resp = chance(50) ? AXI_RESP_SLVERR : AXI_RESP_DECERR;
      b.size = rnd(6);
      b.len  = rnd(chance(20) ? 256 : 16);
      b.addr = rnd(4096);
      b.wrap = chance(30);
    end else if (chance(pct_wrap)) begin
      int lens[4] = '{1, 3, 7, 15};
      b.wrap = 1'b1;
      b.size = chance(pct_narrow) ? rnd(5) : 5;
      b.len  = lens[rnd(4)];
      b.addr = (rnd(4096) >> b.size) << b.size;
    end else begin
      int total;
      int lines;
      b.size = chance(pct_narrow) ? rnd(5) : 5;
      if (chance(pct_long)) begin
        b.len = rnd(256);
      end else begin
        lines = 1 + rnd(4);
        b.len = (lines * LINE_BYTES >> b.size) - 1;
        if (b.len > 255) b.len = 255;
        if (chance(30)) b.len = rnd(b.len + 1);
      end
      total = (b.len + 1) << b.size;
      if (total > 4096) begin
        b.len = (4096 >> b.size) - 1;
        total = 4096;
      end
      b.addr = rnd(4096 - total + 1);
      if (chance(50)) b.addr = (b.addr >> b.size) << b.size;
    end
    b.plan();
    for (int l = 0; l < b.nlines; l++) begin
      int bank;
      if (alternate_banks != 0) begin
        bank = (l + b.serial) % NUM_SC;
      end else begin
        bank = chance(bank_bias) ? 1 : 0;
      end
      b.line_bank.push_back(bank);
      b.line_data.push_back('0);
      b.line_err.push_back(1'b0);
    end
    return b;
  endfunction

  function automatic tb_burst directed_burst(int port, int id, int addr, int len, int size,
                                             bit wrap, int first_bank, int bank_step = 1);
    tb_burst b = new();
    b.port   = port;
    b.id     = id;
    b.serial = serial++;
    b.resp   = AXI_RESP_OKAY;
    b.wrap   = wrap;
    b.size   = size;
    b.len    = len;
    b.addr   = addr;
    b.plan();
    for (int l = 0; l < b.nlines; l++) begin
      b.line_bank.push_back((l * bank_step + first_bank) % NUM_SC);
      b.line_data.push_back('0);
      b.line_err.push_back(1'b0);
    end
    return b;
  endfunction

  // queue of directed bursts, taken ahead of random ones
  tb_burst directed_q[NUM_PORTS][$];

  function automatic void ar_step(int p);
    ar_desc_valid[p] = 1'b0;
    if (ar_cur[p] == null && traffic_on) begin
      if (directed_q[p].size() != 0) begin
        ar_cur[p] = directed_q[p].pop_front();
      end else if (to_push[p] > 0 && chance(pct_ar)) begin
        ar_cur[p] = new_burst(p);
        to_push[p]--;
      end
    end
    if (ar_cur[p] != null) begin
      ar_desc_valid[p] = 1'b1;
      ar_desc_id[p]    = ID_W'(ar_cur[p].id);
      ar_desc[p]       = ar_cur[p].desc();
      if (ar_desc_ready[p]) begin
        // accepted at the coming edge
        tb_burst b = ar_cur[p];
        b.push_cycle = cycle;
        expect_q[p][b.id].push_back(b);
        for (int l = 0; l < b.nlines; l++) begin
          tb_line_req r = new();
          r.burst = b;
          r.line  = l;
          r.bank  = b.line_bank[l];
          r.ready = cycle + 1;
          line_q[p].push_back(r);
        end
        total_bursts[p]++;
        ar_cur[p] = null;
      end
    end
  endfunction

  // the arbiter: one line per bank per cycle, in AR order per port
  function automatic void alloc_step();
    bit taken[NUM_PORTS];
    for (int p = 0; p < NUM_PORTS; p++) taken[p] = 1'b0;
    for (int b = 0; b < NUM_SC; b++) begin
      int cand[$];
      alloc[b]      = 1'b0;
      alloc_port[b] = '0;
      if (!slot_avail[b] || !traffic_on) continue;
      for (int p = 0; p < NUM_PORTS; p++) begin
        if (taken[p] || line_q[p].size() == 0) continue;
        if (line_q[p][0].bank != b || line_q[p][0].ready > cycle) continue;
        if (!quota_ok[p][b] || !chance(pct_alloc)) continue;
        cand.push_back(p);
      end
      if (cand.size() != 0) begin
        int         p = cand[rnd(cand.size())];
        tb_line_req r = line_q[p].pop_front();
        tb_pending  e = new();
        int         k = rnd(100);
        taken[p]      = 1'b1;
        alloc[b]      = 1'b1;
        alloc_port[b] = PORT_W'(p);
        e.burst       = r.burst;
        e.line        = r.line;
        e.slot        = int'(slot[b]);
        e.seq         = alloc_seq++;
        e.due         = cycle + delay_min + rnd(delay_max - delay_min + 1);
        if (r.burst.ret_delay >= 0) begin
          e.due  = cycle + r.burst.ret_delay;
          e.kind = DONE_RET;
        end else if (k < pct_err_line) begin
          e.kind = DONE_ERR;
        end else if (k < pct_err_line + pct_fwd) begin
          e.kind = DONE_FWD;
        end else begin
          e.kind = DONE_RET;
        end
        if (e.kind == DONE_ERR) begin
          r.burst.line_data[r.line] = '0;
          r.burst.line_err[r.line]  = 1'b1;
        end else begin
          r.burst.line_data[r.line] = rand_line();
          r.burst.line_err[r.line]  = (e.kind == DONE_RET) && chance(pct_ret_err);
        end
        pend[b].push_back(e);
        last_progress = cycle;
      end
    end
  endfunction

  function automatic int pick_due(int b, done_kind_e kind);
    int cand[$];
    for (int i = 0; i < pend[b].size(); i++) begin
      if (pend[b][i].kind == kind && pend[b][i].due <= cycle) cand.push_back(i);
    end
    if (cand.size() == 0) return -1;
    if (!ordered_returns) return cand[rnd(cand.size())];

    // in order across both banks
    for (int o = 0; o < NUM_SC; o++) begin
      foreach (pend[o][j]) begin
        if (pend[o][j].kind == kind && pend[o][j].seq < pend[b][cand[0]].seq) return -1;
      end
    end
    return cand[0];
  endfunction

  // DRAM returns with their hints, forwards and error completions
  function automatic void return_step();
    for (int b = 0; b < NUM_SC; b++) begin
      int i;
      ret_valid[b] = 1'b0;
      if (ret_next[b] != null) begin
        ret_valid[b] = 1'b1;
        ret_slot[b]  = ROB_IDX_W'(ret_next[b].slot);
        ret_data[b]  = ret_next[b].burst.line_data[ret_next[b].line];
        ret_err[b]   = ret_next[b].burst.line_err[ret_next[b].line];
        if (log_latency) ret_cycle_log.push_back(cycle);
        ret_next[b] = null;
      end
      hint_valid[b] = 1'b0;
      i             = (ret_budget == 0) ? -1 : pick_due(b, DONE_RET);
      if (i >= 0) begin
        if (ret_budget > 0) ret_budget--;
        ret_next[b]   = pend[b][i];
        hint_valid[b] = 1'b1;
        hint_slot[b]  = ROB_IDX_W'(pend[b][i].slot);
        pend[b].delete(i);
      end

      fwd_valid[b] = 1'b0;
      i            = (credits[b] > 0) ? pick_due(b, DONE_FWD) : -1;
      if (i >= 0) begin
        fwd_valid[b] = 1'b1;
        fwd_slot[b]  = ROB_IDX_W'(pend[b][i].slot);
        fwd_data[b]  = pend[b][i].burst.line_data[pend[b][i].line];
        credits[b]--;
        pend[b].delete(i);
      end

      if (err_cur[b] == null) begin
        i = pick_due(b, DONE_ERR);
        if (i >= 0) begin
          err_cur[b] = pend[b][i];
          pend[b].delete(i);
        end
      end
      err_valid[b] = err_cur[b] != null;
      if (err_cur[b] != null) begin
        err_slot[b] = ROB_IDX_W'(err_cur[b].slot);
        if (err_ready[b]) err_cur[b] = null;
      end
    end
  endfunction

  // R checker
  function automatic void r_step(int p);
    // backpressure for the coming edge
    if (port_hold[p]) begin
      rready[p] = 1'b0;
    end else if (stall_left[p] > 0) begin
      stall_left[p]--;
      rready[p] = 1'b0;
    end else begin
      rready[p] = !chance(bp_pct[p]);
      if (bp_long_max[p] > 0 && chance(2)) stall_left[p] = rnd(bp_long_max[p]);
    end

    if (rvalid[p] && rready[p]) begin
      tb_burst                  b = r_cur[p];
      int                       k;
      logic    [AXI_DATA_W-1:0] exp_data;
      logic    [           1:0] exp_resp;
      if (b == null) begin
        int id = int'(rid[p]);
        if (expect_q[p][id].size() == 0)
          fail($sformatf("port %0d: R beat for ID %0d with no burst", p, id));
        b        = expect_q[p][id].pop_front();
        r_cur[p] = b;
      end
      if (log_latency) beat_log.push_back(cycle);
      if (int'(rid[p]) != b.id)
        fail($sformatf("port %0d: ID %0d inside burst of ID %0d", p, rid[p], b.id));
      k = b.beats_seen;
      if (b.resp != AXI_RESP_OKAY) begin
        exp_data = '0;
        exp_resp = b.resp;
      end else begin
        int l = b.beat_line[k];
        exp_data = b.line_data[l][b.beat_half[k]*AXI_DATA_W+:AXI_DATA_W];
        exp_resp = b.line_err[l] ? AXI_RESP_SLVERR : AXI_RESP_OKAY;
      end
      if (rdata[p] !== exp_data)
        fail($sformatf(
             "port %0d: data mismatch on beat %0d of burst %0d (id %0d addr %h len %0d size %0d wrap %0d)",
             p,
             k,
             b.serial,
             b.id,
             b.addr,
             b.len,
             b.size,
             b.wrap
             ));
      if (rresp[p] !== exp_resp)
        fail($sformatf(
             "port %0d: response %0d, expected %0d on beat %0d of burst %0d",
             p,
             rresp[p],
             exp_resp,
             k,
             b.serial
             ));
      if (rlast[p] !== (k == b.len))
        fail($sformatf("port %0d: rlast %0d on beat %0d of %0d", p, rlast[p], k, b.len + 1));
      b.beats_seen++;
      beats[p]++;
      if (rlast[p]) begin
        r_cur[p] = null;
        done_bursts[p]++;
      end
      last_progress = cycle;
    end
  endfunction

  function automatic bit all_done();
    for (int p = 0; p < NUM_PORTS; p++) begin
      if (to_push[p] != 0 || ar_cur[p] != null || directed_q[p].size() != 0) return 1'b0;
      if (done_bursts[p] != total_bursts[p]) return 1'b0;
    end
    return 1'b1;
  endfunction

  function automatic void clear_model();
    for (int p = 0; p < NUM_PORTS; p++) begin
      ar_cur[p] = null;
      r_cur[p]  = null;
      line_q[p].delete();
      directed_q[p].delete();
      for (int i = 0; i < NUM_IDS; i++) expect_q[p][i].delete();
      done_bursts[p]  = 0;
      total_bursts[p] = 0;
      stall_left[p]   = 0;
    end
    for (int b = 0; b < NUM_SC; b++) begin
      pend[b].delete();
      ret_next[b] = null;
      err_cur[b]  = null;
      credits[b]  = FWD_DEPTH;
    end
  endfunction

  function automatic void drive_idle();
    ar_desc_valid = '0;
    alloc         = '0;
    alloc_port    = '0;
    hint_valid    = '0;
    ret_valid     = '0;
    fwd_valid     = '0;
    err_valid     = '0;
    rready        = '0;
  endfunction

  // every decision is made on the falling edge and takes effect at the next rising edge
  always @(negedge clk) begin
    if (rst_n) begin
      for (int p = 0; p < NUM_PORTS; p++) begin
        r_step(p);
        ar_step(p);
      end
      alloc_step();
      return_step();
      if (traffic_on && cycle - last_progress > watchdog_limit) fail("watchdog: no progress");
      if (cycle > cycle_limit) fail("cycle limit reached");
    end else begin
      drive_idle();
    end
  end

  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (rst_n) begin
      for (int b = 0; b < NUM_SC; b++) begin
        if (fwd_credit[b]) credits[b]++;
        if (credits[b] > FWD_DEPTH) fail("more forward credits than buffer entries");
      end
    end
  end

  initial begin
    clk = 1'b0;
    forever #5 clk = ~clk;
  end

  task automatic wait_cycles(int n);
    repeat (n) @(posedge clk);
  endtask

  task automatic wait_done();
    while (!all_done()) @(posedge clk);
  endtask

  task automatic do_reset(int n);
    @(negedge clk);
    rst_n      = 1'b0;
    traffic_on = 1'b0;
    drive_idle();
    repeat (n) @(posedge clk);
    clear_model();
    @(negedge clk);
    check_in_reset();
    rst_n      = 1'b1;
    traffic_on = 1'b1;
  endtask

  // nothing is offered or accepted while reset is asserted
  function automatic void check_in_reset();
    if (ar_desc_ready != '0) fail("descriptor ready in reset");
    if (slot_avail != '0) fail("slot offered in reset");
    if (quota_ok != '0) fail("quota granted in reset");
    if (err_ready != '0) fail("error completion ready in reset");
    if (rvalid != '0) fail("R valid in reset");
    if (fwd_credit != '0) fail("forward credit in reset");
  endfunction

  // no slot is held once everything has been sent
  task automatic check_idle();
    wait_cycles(20);
    for (int p = 0; p < NUM_PORTS; p++) begin
      if (rvalid[p]) fail("R valid with no burst outstanding");
      for (int b = 0; b < NUM_SC; b++) begin
        if (!quota_ok[p][b]) fail("quota still taken after the last burst");
      end
    end
    if (dut.g_bank[0].u_bank.held_r != '0 || dut.g_bank[1].u_bank.held_r != '0)
      fail("slots still held after the last burst");
    for (int b = 0; b < NUM_SC; b++) begin
      if (!slot_avail[b]) fail("no free slot offered when idle");
      if (credits[b] != FWD_DEPTH) fail("forward credits lost");
    end
  endtask

  function automatic void defaults();
    bursts_per_port = 400;
    pct_wrap        = 15;
    pct_narrow      = 25;
    pct_err_burst   = 5;
    pct_fwd         = 10;
    pct_err_line    = 3;
    pct_ret_err     = 3;
    pct_long        = 5;
    pct_alloc       = 80;
    pct_ar          = 50;
    delay_min       = 1;
    delay_max       = 40;
    num_ids         = 4;
    alternate_banks = 0;
    bank_bias       = 50;
    watchdog_limit  = 20000;
    cycle_limit     = 2000000;
    for (int p = 0; p < NUM_PORTS; p++) begin
      bp_pct[p]      = 20;
      bp_long_max[p] = 0;
      port_hold[p]   = 1'b0;
    end
  endfunction

  function automatic void args();
    int v;
    if ($value$plusargs("bursts=%d", v)) bursts_per_port = v;
    if ($value$plusargs("bp=%d", v)) for (int p = 0; p < NUM_PORTS; p++) bp_pct[p] = v;
    if ($value$plusargs("bp_long=%d", v)) for (int p = 0; p < NUM_PORTS; p++) bp_long_max[p] = v;
    if ($value$plusargs("wrap=%d", v)) pct_wrap = v;
    if ($value$plusargs("narrow=%d", v)) pct_narrow = v;
    if ($value$plusargs("err_burst=%d", v)) pct_err_burst = v;
    if ($value$plusargs("fwd=%d", v)) pct_fwd = v;
    if ($value$plusargs("err_line=%d", v)) pct_err_line = v;
    if ($value$plusargs("ret_err=%d", v)) pct_ret_err = v;
    if ($value$plusargs("long=%d", v)) pct_long = v;
    if ($value$plusargs("ids=%d", v)) num_ids = v;
    if ($value$plusargs("delay_max=%d", v)) delay_max = v;
    if ($value$plusargs("bank_bias=%d", v)) bank_bias = v;
  endfunction

  function automatic void start_traffic();
    for (int p = 0; p < NUM_PORTS; p++) to_push[p] = bursts_per_port;
    traffic_on = 1'b1;
  endfunction

  // random traffic on every port until all of it has been checked
  task automatic run_random();
    start_traffic();
    wait_done();
    check_idle();
  endtask

  // Port 0 fills its quota with ID 5 bursts under heavy R backpressure, and the ID 6 bursts
  // behind them, split across both banks, must still get through. A burst that started on R
  // while only partly allocated would hang here, so the watchdog catches it.
  task automatic run_deadlock();
    bursts_per_port = 150;
    num_ids         = 2;
    pct_err_burst   = 0;
    pct_wrap        = 0;
    pct_narrow      = 0;

    // the exact case: eight ID 5 bursts fill the port's quota in bank 1 and return late, while
    // the first line of the ID 6 burst behind them returns at once into bank 0
    traffic_on      = 1'b1;
    for (int i = 0; i < 8; i++) begin
      tb_burst b5 = directed_burst(0, 5, 256 * i, 7, 5, 1'b0, 1, 0);
      b5.ret_delay = 300;
      directed_q[0].push_back(b5);
    end
    begin
      tb_burst b6 = directed_burst(0, 6, 3072, 3, 5, 1'b0, 0);
      b6.ret_delay = 1;
      directed_q[0].push_back(b6);
    end
    wait_done();
    $display("quota case done at cycle %0d", cycle);

    bp_pct[0]      = 85;
    bp_long_max[0] = 400;
    for (int round = 0; round < 6; round++) begin
      for (int i = 0; i < 20; i++) begin
        directed_q[0].push_back(directed_burst(0, 5, 256 * (i % 8), 7, 5, 1'b0, i % 2));
      end
      for (int i = 0; i < 4; i++) begin
        directed_q[0].push_back(directed_burst(0, 6, 1024, 31, 5, 1'b0, i % 2));
        directed_q[0].push_back(directed_burst(0, 6, 2048, 63, 5, 1'b0, 1));
      end
      directed_q[0].push_back(directed_burst(0, 6, 0, 127, 5, 1'b0, round % 2, 0));
    end
    to_push[0] = 0;
    for (int p = 1; p < NUM_PORTS; p++) to_push[p] = bursts_per_port;
    traffic_on = 1'b1;
    wait_done();
    check_idle();
  endtask

  // R backpressure on port 0 must not hold up the other ports
  task automatic run_isolation();
    port_hold[0] = 1'b1;
    for (int p = 0; p < NUM_PORTS; p++) to_push[p] = bursts_per_port;
    traffic_on = 1'b1;
    while (!(done_bursts[1] == bursts_per_port && done_bursts[2] == bursts_per_port &&
             done_bursts[3] == bursts_per_port)) begin
      @(posedge clk);
      last_progress = cycle;
      if (cycle > 400000) fail("ports 1 to 3 stalled behind port 0");
    end
    if (done_bursts[0] != 0) fail("port 0 sent R while held");
    $display("ports 1 to 3 finished at cycle %0d with port 0 held", cycle);
    port_hold[0] = 1'b0;
    wait_done();
    check_idle();
  endtask

  // A burst that pushes no lines, as a decode error or FIXED burst does.
  function automatic tb_burst error_burst(int port, int id, int len);
    tb_burst b = new();
    b.port   = port;
    b.id     = id;
    b.serial = serial++;
    b.resp   = chance(50) ? AXI_RESP_SLVERR : AXI_RESP_DECERR;
    b.wrap   = 1'b0;
    b.size   = 5;
    b.len    = len;
    b.addr   = 64 * rnd(64);
    b.plan();
    return b;
  endfunction

  // Port 0 holds R while its burst table fills, and ports 1 to 3 keep their random traffic
  // going. With the table full, exactly 64 descriptors are in, the next one waits, and the
  // other ports still finish bursts.
  task automatic fill_table(int phase, bit quota_full);
    int done_other;
    int base = total_bursts[0];
    int held;
    int bank = 0;
    port_hold[0] = 1'b1;
    for (int i = 0; i < TABLE_BURSTS + 4; i++) begin
      if (!quota_full && (i % 4 == 3)) begin
        directed_q[0].push_back(error_burst(0, i % num_ids, rnd(4)));
      end else begin
        directed_q[0].push_back(directed_burst(0, i % num_ids, 64 * (i % 64), 1, 5, 1'b0, bank));
        bank = 1 - bank;
      end
    end
    traffic_on = 1'b1;
    while (total_bursts[0] - base < TABLE_BURSTS) begin
      automatic int accepted = total_bursts[0];
      repeat (2000) begin
        @(posedge clk);
        last_progress = cycle;
      end
      if (total_bursts[0] == accepted)
        fail($sformatf(
             "port 0 stopped at %0d bursts with R stalled, table is %0d",
             total_bursts[0] - base,
             TABLE_BURSTS
             ));
    end

    // hold long enough for every line of port 0 to come back and wait in its bank
    done_other = done_bursts[1] + done_bursts[2] + done_bursts[3];
    repeat (600) begin
      @(posedge clk);
      last_progress = cycle;
    end
    held = total_bursts[0] - base;
    if (held != TABLE_BURSTS)
      fail($sformatf("port 0 holds %0d bursts with R stalled, table is %0d", held, TABLE_BURSTS));
    if (ar_desc_ready[0] || ar_cur[0] == null) fail("descriptor accepted into a full table");
    if (done_bursts[0] != base) fail("port 0 sent R while held");
    if (line_q[0].size() != 0) fail("port 0 lines still waiting for slots");
    if (quota_full && (quota_ok[0] != '0)) fail("port 0 quota not taken by its one-line bursts");
    if (!quota_full && (quota_ok[0] != '1)) fail("port 0 quota taken by a table of 48 lines");
    if (done_bursts[1] + done_bursts[2] + done_bursts[3] == done_other)
      fail("ports 1 to 3 stalled behind a full table on port 0");
    $display("phase %0d: port 0 table full at %0d bursts, ports 1 to 3 sent %0d bursts meanwhile",
             phase, held, done_bursts[1] + done_bursts[2] + done_bursts[3] - done_other);

    while (to_push[1] + to_push[2] + to_push[3] != 0 || done_bursts[1] != total_bursts[1] ||
           done_bursts[2] != total_bursts[2] || done_bursts[3] != total_bursts[3]) begin
      @(posedge clk);
      last_progress = cycle;
      if (cycle > cycle_limit) fail("ports 1 to 3 did not finish behind port 0");
    end
    if (total_bursts[0] - base != TABLE_BURSTS) fail("port 0 table grew while held");
    port_hold[0] = 1'b0;
    wait_done();
    check_idle();
  endtask

  // First the table and both quotas full at once (32 lines per bank), then the table alone
  // with quota to spare.
  task automatic run_table_full();
    for (int p = 1; p < NUM_PORTS; p++) to_push[p] = bursts_per_port;
    fill_table(1, 1'b1);
    for (int p = 1; p < NUM_PORTS; p++) to_push[p] = bursts_per_port;
    fill_table(2, 1'b0);
  endtask

  // an idle single-line read leaves R one cycle after its DRAM return, and so does each line of
  // a burst whose lines return one at a time
  task automatic run_latency();
    tb_burst b;
    bp_pct[0]       = 0;
    pct_fwd         = 0;
    pct_err_line    = 0;
    pct_ret_err     = 0;
    delay_min       = 12;
    delay_max       = 12;
    traffic_on      = 1'b1;
    log_latency     = 1'b1;
    ordered_returns = 1'b1;
    for (int i = 0; i < 20; i++) begin
      directed_q[0].push_back(directed_burst(0, i % 3, 64 * i, 1, 5, 1'b0, i % 2));
      wait_done();
      wait_cycles(30);
    end
    if (ret_cycle_log.size() != 20 || beat_log.size() != 40) fail("latency log incomplete");
    for (int i = 0; i < 20; i++) begin
      if (beat_log[2*i] - ret_cycle_log[i] != 1)
        fail($sformatf("first R beat %0d cycles after the return", beat_log[2*i] - ret_cycle_log[i]
             ));
    end
    $display("return to first R beat: 1 cycle on all 20 idle reads");

    ret_cycle_log.delete();
    beat_log.delete();
    delay_min  = 1;
    delay_max  = 1;
    ret_budget = 0;
    b          = directed_burst(0, 1, 0, 7, 5, 1'b0, 0);
    directed_q[0].push_back(b);
    while (line_q[0].size() != 0 || b.push_cycle == 0) @(posedge clk);
    wait_cycles(10);
    for (int l = 0; l < 4; l++) begin
      ret_budget = 1;
      while (b.beats_seen < 2 * l + 2) @(posedge clk);
      wait_cycles(15);
    end
    ret_budget = -1;
    wait_done();
    if (ret_cycle_log.size() != 4 || beat_log.size() != 8) fail("burst latency log incomplete");
    for (int l = 0; l < 4; l++) begin
      if (beat_log[2*l] - ret_cycle_log[l] != 1)
        fail($sformatf(
             "line %0d of a burst left R %0d cycles after its return",
             l,
             beat_log[2*l] - ret_cycle_log[l]
             ));
    end
    $display("lines returned one at a time: first beat 1 cycle after each return");
    log_latency = 1'b0;
    check_idle();
  endtask

  // lines already in the banks drain at one beat per cycle on every port
  task automatic run_drain();
    for (int p = 0; p < NUM_PORTS; p++) port_hold[p] = 1'b1;
    pct_fwd      = 0;
    pct_err_line = 0;
    delay_min    = 1;
    delay_max    = 8;
    pct_alloc    = 100;
    traffic_on   = 1'b1;
    for (int p = 0; p < NUM_PORTS; p++) begin
      for (int i = 0; i < 8; i++) begin
        directed_q[p].push_back(directed_burst(p, i % 4, 512 * i, 15, 5, 1'b0, p % 2));
      end
    end
    wait_cycles(600);
    last_progress = cycle;
    for (int b = 0; b < NUM_SC; b++) begin
      if (pend[b].size() != 0 || ret_next[b] != null) fail("lines still pending before the drain");
    end
    for (int p = 0; p < NUM_PORTS; p++) begin
      port_hold[p] = 1'b0;
      bp_pct[p]    = 0;
      beats[p]     = 0;
    end
    begin
      longint start = cycle;
      longint span;
      wait_done();
      span = cycle - start;
      for (int p = 0; p < NUM_PORTS; p++) begin
        $display("port %0d: %0d beats in %0d cycles", p, beats[p], span);
      end
      if (span > 128 + 16) fail($sformatf("drain of 128 beats per port took %0d cycles", span));
    end
    check_idle();
  endtask

  // one port streaming four-line reads with prompt returns keeps R busy
  task automatic run_stream();
    longint first_beat;
    real    rate;
    bp_pct[0]    = 0;
    pct_fwd      = 0;
    pct_err_line = 0;
    delay_min    = 2;
    delay_max    = 6;
    pct_alloc    = 100;
    pct_ar       = 100;
    traffic_on   = 1'b1;
    for (int i = 0; i < 300; i++) begin
      directed_q[0].push_back(directed_burst(0, i % 4, 256 * (i % 16), 7, 5, 1'b0, i % 2));
    end
    while (beats[0] == 0) @(posedge clk);
    first_beat = cycle;
    wait_done();
    rate = real'(beats[0]) / real'(cycle - first_beat);
    $display("port 0: %0d beats in %0d cycles (%0.3f per cycle)", beats[0], cycle - first_beat,
             rate);
    if (rate < 0.9) fail("one port streaming reads sends under 0.9 beats per cycle");
    check_idle();
  endtask

  // random traffic with a reset in the middle, then traffic from the first cycle after it
  task automatic run_reset();
    start_traffic();
    wait_cycles(3000 + rnd(2000));
    do_reset(3);
    for (int p = 0; p < NUM_PORTS; p++) to_push[p] = bursts_per_port / 2;
    wait_done();
    check_idle();
  endtask

  // the macro branch of the RAM wrapper must behave like the behavioral array
  logic                 ram_we;
  logic [ROB_IDX_W-1:0] ram_waddr;
  logic [   LINE_W-1:0] ram_wdata;
  logic                 ram_re;
  logic [ROB_IDX_W-1:0] ram_raddr;
  logic [   LINE_W-1:0] ram_rdata_macro;
  logic [   LINE_W-1:0] ram_rdata_array;

  tmc_ram_1r1w #(
    .WIDTH     (LINE_W),
    .DEPTH     (ROB_DEPTH),
    .USE_MACROS(1'b1)
  ) u_ram_macro (
    .clk    (clk),
    .i_we   (ram_we),
    .i_waddr(ram_waddr),
    .i_wdata(ram_wdata),
    .i_re   (ram_re),
    .i_raddr(ram_raddr),
    .o_rdata(ram_rdata_macro)
  );

  tmc_ram_1r1w #(
    .WIDTH     (LINE_W),
    .DEPTH     (ROB_DEPTH),
    .USE_MACROS(1'b0)
  ) u_ram_array (
    .clk    (clk),
    .i_we   (ram_we),
    .i_waddr(ram_waddr),
    .i_wdata(ram_wdata),
    .i_re   (ram_re),
    .i_raddr(ram_raddr),
    .o_rdata(ram_rdata_array)
  );

  // the small-table branch, checked against the array on the forward buffer's width
  localparam int SMALL_DEPTH = 32;
  localparam int SMALL_W = ROB_IDX_W + LINE_W;

  logic               small_re;
  logic [        4:0] small_waddr;
  logic [        4:0] small_raddr;
  logic [SMALL_W-1:0] small_rdata_macro;
  logic [SMALL_W-1:0] small_rdata_array;

  assign small_waddr = ram_waddr[4:0];
  assign small_raddr = ram_raddr[4:0];

  tmc_ram_1r1w #(
    .WIDTH     (SMALL_W),
    .DEPTH     (SMALL_DEPTH),
    .USE_MACROS(1'b1)
  ) u_small_macro (
    .clk    (clk),
    .i_we   (ram_we),
    .i_waddr(small_waddr),
    .i_wdata({ram_waddr, ram_wdata}),
    .i_re   (small_re),
    .i_raddr(small_raddr),
    .o_rdata(small_rdata_macro)
  );

  tmc_ram_1r1w #(
    .WIDTH     (SMALL_W),
    .DEPTH     (SMALL_DEPTH),
    .USE_MACROS(1'b0)
  ) u_small_array (
    .clk    (clk),
    .i_we   (ram_we),
    .i_waddr(small_waddr),
    .i_wdata({ram_waddr, ram_wdata}),
    .i_re   (small_re),
    .i_raddr(small_raddr),
    .o_rdata(small_rdata_array)
  );

  // the 64-entry branch on the line ring's width, and a padded 128-entry column
  localparam int MID_DEPTH = 64;
  localparam int NARROW_W = 8;

  logic                mid_re;
  logic [         5:0] mid_waddr;
  logic [         5:0] mid_raddr;
  logic [NARROW_W-1:0] mid_rdata_macro;
  logic [NARROW_W-1:0] mid_rdata_array;
  logic [NARROW_W-1:0] narrow_rdata_macro;

  assign mid_waddr = ram_waddr[5:0];
  assign mid_raddr = ram_raddr[5:0];

  tmc_ram_1r1w #(
    .WIDTH     (NARROW_W),
    .DEPTH     (MID_DEPTH),
    .USE_MACROS(1'b1)
  ) u_mid_macro (
    .clk    (clk),
    .i_we   (ram_we),
    .i_waddr(mid_waddr),
    .i_wdata(ram_wdata[NARROW_W-1:0]),
    .i_re   (mid_re),
    .i_raddr(mid_raddr),
    .o_rdata(mid_rdata_macro)
  );

  tmc_ram_1r1w #(
    .WIDTH     (NARROW_W),
    .DEPTH     (MID_DEPTH),
    .USE_MACROS(1'b0)
  ) u_mid_array (
    .clk    (clk),
    .i_we   (ram_we),
    .i_waddr(mid_waddr),
    .i_wdata(ram_wdata[NARROW_W-1:0]),
    .i_re   (mid_re),
    .i_raddr(mid_raddr),
    .o_rdata(mid_rdata_array)
  );

  tmc_ram_1r1w #(
    .WIDTH     (NARROW_W),
    .DEPTH     (ROB_DEPTH),
    .USE_MACROS(1'b1)
  ) u_narrow_macro (
    .clk    (clk),
    .i_we   (ram_we),
    .i_waddr(ram_waddr),
    .i_wdata(ram_wdata[NARROW_W-1:0]),
    .i_re   (ram_re),
    .i_raddr(ram_raddr),
    .o_rdata(narrow_rdata_macro)
  );

  task automatic run_ram_equiv();
    bit                  written_mid   [  MID_DEPTH];
    bit                  mid_next;
    logic [NARROW_W-1:0] mid_expect;
    logic [NARROW_W-1:0] mid_shadow    [  MID_DEPTH];
    int                  mid_checked;
    bit                  written_small [SMALL_DEPTH];
    bit                  small_next;
    logic [ SMALL_W-1:0] small_expect;
    logic [ SMALL_W-1:0] small_shadow  [SMALL_DEPTH];
    int                  small_checked;
    bit                  written       [  ROB_DEPTH];
    logic [  LINE_W-1:0] shadow        [  ROB_DEPTH];
    bit                  check_next;
    int                  checked;
    logic [  LINE_W-1:0] expect_data;
    foreach (written[i]) written[i] = 1'b0;
    foreach (written_small[i]) written_small[i] = 1'b0;
    check_next    = 1'b0;
    checked       = 0;
    small_next    = 1'b0;
    small_checked = 0;
    foreach (written_mid[i]) written_mid[i] = 1'b0;
    mid_next    = 1'b0;
    mid_checked = 0;
    for (int n = 0; n < 20000; n++) begin
      @(negedge clk);
      if (small_next) begin
        if (small_rdata_macro !== small_expect || small_rdata_array !== small_expect)
          fail("small RAM macro and array disagree");
        small_checked++;
      end
      if (mid_next) begin
        if (mid_rdata_macro !== mid_expect || mid_rdata_array !== mid_expect)
          fail("64-entry RAM macro and array disagree");
        mid_checked++;
      end
      if (check_next) begin
        if (ram_rdata_macro !== expect_data || ram_rdata_array !== expect_data)
          fail("RAM macro and array disagree");
        if (narrow_rdata_macro !== expect_data[NARROW_W-1:0])
          fail("padded RAM column disagrees with the data written");
        checked++;
      end else if (checked != 0 && ram_rdata_macro !== ram_rdata_array) begin
        fail("RAM read data not held between reads");
      end
      ram_we    = chance(60);
      ram_waddr = ROB_IDX_W'(rnd(ROB_DEPTH));
      ram_wdata = rand_line();
      ram_re    = chance(60);
      ram_raddr = ROB_IDX_W'(rnd(ROB_DEPTH));
      if (ram_re && ram_we && ram_raddr == ram_waddr) ram_re = 1'b0;
      if (ram_re && !written[ram_raddr]) ram_re = 1'b0;
      check_next = ram_re;
      if (ram_re) expect_data = shadow[ram_raddr];
      small_re = chance(60) && written_small[small_raddr] &&
        !(ram_we && small_waddr == small_raddr);
      small_next = small_re;
      if (small_re) small_expect = small_shadow[small_raddr];
      mid_re   = chance(60) && written_mid[mid_raddr] && !(ram_we && mid_waddr == mid_raddr);
      mid_next = mid_re;
      if (mid_re) mid_expect = mid_shadow[mid_raddr];
      if (ram_we) begin
        written_mid[mid_waddr] = 1'b1;
        mid_shadow[mid_waddr]  = ram_wdata[NARROW_W-1:0];
      end
      if (ram_we) begin
        written_small[small_waddr] = 1'b1;
        small_shadow[small_waddr]  = {ram_waddr, ram_wdata};
      end
      if (ram_we) begin
        written[ram_waddr] = 1'b1;
        shadow[ram_waddr]  = ram_wdata;
      end
    end
    ram_we   = 1'b0;
    ram_re   = 1'b0;
    small_re = 1'b0;
    mid_re   = 1'b0;
    if (checked < 5000 || small_checked < 5000 || mid_checked < 5000)
      fail("too few RAM reads compared");
    $display("RAM wrapper: %0d reads compared", checked);
  endtask

  initial begin
    if (!$value$plusargs("test=%s", test_name)) test_name = "random";
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    void'($urandom(seed));
    defaults();
    args();
    cfg             = '0;
    cycle           = 0;
    last_progress   = 0;
    serial          = 0;
    alloc_seq       = 0;
    traffic_on      = 1'b0;
    log_latency     = 1'b0;
    ordered_returns = 1'b0;
    ret_budget      = -1;
    ram_we          = 1'b0;
    ram_re          = 1'b0;
    small_re        = 1'b0;
    mid_re          = 1'b0;
    for (int p = 0; p < NUM_PORTS; p++) begin
      to_push[p] = 0;
      beats[p]   = 0;
    end
    clear_model();
    drive_idle();
    rst_n = 1'b0;
    repeat (4) @(posedge clk);
    @(negedge clk);
    check_in_reset();
    rst_n = 1'b1;

    case (test_name)
      "random", "smoke", "errors", "narrow", "backpressure": run_random();
      "deadlock": run_deadlock();
      "isolation": run_isolation();
      "table_full": run_table_full();
      "latency": run_latency();
      "drain": run_drain();
      "reset": run_reset();
      "stream": run_stream();
      "ram_equiv": run_ram_equiv();
      default: fail($sformatf("unknown test %s", test_name));
    endcase

    $display("%s: %0d cycles, bursts per port %0d %0d %0d %0d", test_name, cycle, done_bursts[0],
             done_bursts[1], done_bursts[2], done_bursts[3]);
    $display("TEST PASSED");
    $finish;
  end

endmodule
