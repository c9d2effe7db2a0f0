// PRAC manager unit testbench: issue-stage model, window reference, cadence, RAA and throttle.
// The manager takes the slots, the ACT port and the power states a cycle late, as the PHY
// interface and the sequencer register them, and the issue-stage model counts its own ACT of
// the previous cycle against the gates for one more ACT.
module tb_prac;
  import tmc_pkg::*;

  localparam int BANKS = 16;
  localparam longint NEVER = 64'h3fff_ffff_ffff;

  typedef struct {
    longint ck;
    tmc_cmd_e cmd;
    int rank;
  } maint_rec_t;

  // clock and reset
  logic clk;
  logic rst_n;
  longint cycle;

  initial begin
    clk = 1'b0;
    forever #5 clk = ~clk;
  end

  always @(posedge clk) cycle <= cycle + 1;

  // settings
  string test_name;
  string tim_name;
  int seed;
  int cycles;
  int ranks;
  int alert_pct;
  int col_pct;
  int act_pct;
  int pre_pct;
  int ref_pct;
  int pd_pct;
  int sr_pct;
  int errors;

  tmc_cfg_t cfg;
  tmc_timing_t tim;
  tmc_prac_cfg_t pcfg;

  // DUT
  logic alert;
  logic dram_reset;
  tmc_issue_t [NUM_SLOTS-1:0] issue;
  logic [PORT_W-1:0] act_port;
  tmc_issue_t [NUM_SLOTS-1:0] issue_r;
  logic [PORT_W-1:0] act_port_r;
  logic act_scrub;
  logic act_scrub_r;
  tmc_pwr_e [MAX_RANKS-1:0] pwr;
  tmc_pwr_e pwr_prev[MAX_RANKS];
  // the power state the refresh engine's registered request was formed from
  tmc_pwr_e pwr_ref[MAX_RANKS];
  tmc_maint_src_t req;
  tmc_act_gate_t gate;
  logic [MAX_RANKS-1:0] obligation;
  logic [MAX_RANKS-1:0] abo_start;
  logic [MAX_RANKS-1:0] wake;
  logic [31:0] alert_count;
  logic alert_event;
  logic throttled;
  logic throttle_on;
  logic raa_rfm;
  logic ts_window;
  logic srx_allowed;

  tmc_prac u_dut (
    .clk          (clk),
    .rst_n        (rst_n),
    .i_cfg        (cfg),
    .i_tim        (tim),
    .i_prac_cfg   (pcfg),
    .i_alert      (alert),
    .i_dram_reset (dram_reset),
    .i_issue      (issue_r),
    .i_act_port   (act_port_r),
    .i_act_scrub  (act_scrub_r),
    .i_pwr        (pwr),
    .o_req        (req),
    .o_gate       (gate),
    .o_obligation (obligation),
    .o_abo_start  (abo_start),
    .o_wake       (wake),
    .o_ts_window  (ts_window),
    .o_srx_allowed(srx_allowed),
    .o_alert_count(alert_count),
    .o_alert_event(alert_event),
    .o_throttled  (throttled),
    .o_throttle_on(throttle_on),
    .o_raa_rfm    (raa_rfm)
  );

  logic [MAX_RANKS-1:0] abo_start_d1;

  always @(posedge clk) begin
    if (!rst_n) begin
      issue_r      <= '0;
      act_port_r   <= '0;
      act_scrub_r  <= 1'b0;
      abo_start_d1 <= '0;
    end else begin
      issue_r      <= issue;
      act_port_r   <= act_port;
      act_scrub_r  <= act_scrub;
      abo_start_d1 <= abo_start;
    end
  end

  // the ACT gates as the issue stage applies them, with its ACT of the previous cycle
  function automatic bit prev_act_to(int r);
    return issue_r[1].cmd.valid && issue_r[1].cmd.cmd == CMD_ACT && int'(issue_r[1].cmd.rank) == r;
  endfunction

  function automatic bit act_gated(int r, logic [BANK_IDX_W-1:0] bi, int port, bit scrub);
    return gate.act_block[r] || (prev_act_to(r) && gate.act_block_next[r]) ||
      gate.bank_act_block[bi] ||
      (!scrub && (gate.port_act_block[port] ||
                  (issue_r[1].cmd.valid && issue_r[1].cmd.cmd == CMD_ACT && !act_scrub_r &&
                   int'(act_port_r) == port && gate.port_act_block_next[port])));
  endfunction

  function automatic void fail(string msg);
    errors++;
    if (errors <= 20) $display("ERROR cycle %0d: %s", cycle, msg);
  endfunction

  // timing sets, in CK
  function automatic void set_timing(string name);
    tim = '0;
    if (name == "3200") begin
      tim.t_rcd = 26; tim.t_rp = 58; tim.t_ras = 26; tim.t_rc = 84; tim.t_rtp = 12;
      tim.t_wr = 48; tim.cwl = 24; tim.cl = 26; tim.t_rfc = 472; tim.t_rfcsb = 208;
      tim.t_rfm = 472; tim.t_abo = 288; tim.t_xp = 12; tim.t_xs = 488;
    end else if (name == "small") begin
      tim.t_rcd = 6; tim.t_rp = 10; tim.t_ras = 12; tim.t_rc = 22; tim.t_rtp = 4;
      tim.t_wr = 10; tim.cwl = 6; tim.cl = 8; tim.t_rfc = 90; tim.t_rfcsb = 40;
      tim.t_rfm = 60; tim.t_abo = 150; tim.t_xp = 6; tim.t_xs = 100;
    end else begin
      tim.t_rcd = 62; tim.t_rp = 137; tim.t_ras = 61; tim.t_rc = 198; tim.t_rtp = 29;
      tim.t_wr = 114; tim.cwl = 60; tim.cl = 62; tim.t_rfc = 1121; tim.t_rfcsb = 494;
      tim.t_rfm = 1121; tim.t_abo = 684; tim.t_xp = 29; tim.t_xs = 1159;
    end
  endfunction

  // ---------------------------------------------------------------------------------------
  // issue-stage model
  bit     open[MAX_RANKS][BANKS];
  longint act_ok[MAX_RANKS][BANKS];
  longint pre_ok[MAX_RANKS][BANKS];
  longint col_ok[MAX_RANKS][BANKS];
  longint rank_ok[MAX_RANKS];
  tmc_pwr_e pwr_m[MAX_RANKS];
  int     wake_delay[MAX_RANKS];
  bit     spill;
  bit     traffic_on;
  bit     fake_refresh;
  tmc_maint_req_t fake_ref;
  bit     sr_rank1;
  maint_rec_t maint_log[$];

  // A maintenance command waits a cycle after any command to its rank, and the rank takes no
  // command in the cycle after a maintenance command to it.
  longint last_cmd[MAX_RANKS];
  longint last_maint[MAX_RANKS];

  // With +prepb_near, PREpb goes only to a rank whose first RFMab is due within that many CK,
  // and then in every cycle the row slot and the gates allow, so that a drain meets a run of
  // them.
  int     prepb_near;
  int     prepb_drained;
  int     need_clear[MAX_RANKS];

  // scripted self-refresh of rank 0 for the tXS test
  bit     xs_test;
  int     xs_state;
  int     xs_offset;
  longint xs_srx_at;
  longint xs_srx_ck;
  longint xs_alert_at;

  function automatic int first_phase(longint earliest, bit [8:0] taken, bit two_ck);
    for (int p = 0; p < 8; p++) begin
      if (8 * cycle + p >= earliest && !taken[p] && !(two_ck && taken[p+1])) return p;
    end
    return -1;
  endfunction

  function automatic bit rank_after_maint(int r);
    return last_maint[r] == cycle - 1;
  endfunction

  // the issue stage sends no PREpb to a rank that the gate or a drain request closes
  function automatic bit pre_gated(int r, tmc_maint_req_t m, bit m_valid);
    return gate.pre_block[r] || (m_valid && m.drain && int'(m.rank) == r);
  endfunction

  function automatic int first_open(int r);
    for (int b = 0; b < BANKS; b++) if (open[r][b]) return b;
    return -1;
  endfunction

  function automatic bit rank_closed(int r);
    for (int b = 0; b < BANKS; b++) if (open[r][b]) return 0;
    return 1;
  endfunction

  function automatic longint rank_act_ready(int r);
    longint t = rank_ok[r];
    for (int b = 0; b < BANKS; b++) if (act_ok[r][b] > t) t = act_ok[r][b];
    return t;
  endfunction

  function automatic longint rank_pre_ready(int r);
    longint t = rank_ok[r];
    for (int b = 0; b < BANKS; b++) if (open[r][b] && pre_ok[r][b] > t) t = pre_ok[r][b];
    return t;
  endfunction

  function automatic longint max2(longint a, longint b);
    return a > b ? a : b;
  endfunction

  function automatic tmc_phy_cmd_t set_bank(tmc_phy_cmd_t c, int r, int b);
    c.rank = RANK_W'(r);
    c.bg   = BG_W'(b % 8);
    c.ba   = BA_W'(b / 8);
    return c;
  endfunction

  function automatic tmc_maint_req_t mk_req(tmc_cmd_e cmd, int r, int ba);
    tmc_maint_req_t m = '0;
    m.valid = 1;
    m.cmd   = cmd;
    m.rank  = RANK_W'(r);
    m.ba    = BA_W'(ba);
    return m;
  endfunction

  // commands of the current cycle, built at the falling edge
  task automatic build_issue();
    tmc_issue_t [NUM_SLOTS-1:0] is;
    bit [8:0] taken;
    tmc_maint_req_t m;
    logic [BG_W-1:0] m_bg;
    bit m_valid;
    bit col_rank_used[MAX_RANKS];
    int p;
    is = '0;
    act_scrub = 0;
    taken = '0;
    taken[0] = spill;
    col_rank_used = '{default: 0};
    m = '0;
    m_valid = 0;

    // sequencer: power-down and self-refresh
    if (xs_test) begin
      if (xs_state == 0 && pwr_m[0] == PWR_AWAKE && !obligation[0]) begin
        m = mk_req(CMD_SRE, 0, 0);
        m.drain = 1;
        m_valid = 1;
      end else if (xs_state == 1 && pwr_m[0] == PWR_SR && cycle >= xs_srx_at) begin
        m = mk_req(CMD_SRX, 0, 0);
        m_valid = 1;
      end
    end
    for (int r = 0; r < ranks && !m_valid && !xs_test; r++) begin
      if (pwr_m[r] == PWR_PD && (wake[r] || $urandom_range(99) < 2)) begin
        if (wake_delay[r] > 0) wake_delay[r]--;
        else begin
          m = mk_req(CMD_PDX, r, 0);
          m_valid = 1;
        end
      end else if (pwr_m[r] == PWR_SR && $urandom_range(999) < 3) begin
        m = mk_req(CMD_SRX, r, 0);
        m_valid = 1;
      end else if (pwr_m[r] == PWR_AWAKE && !obligation[r] && rank_closed(r) &&
                   !(req.req.valid && req.req.rank == RANK_W'(r))) begin
        if ($urandom_range(999) < pd_pct) begin
          m = mk_req(CMD_PDE, r, 0);
          m_valid = 1;
          wake_delay[r] = $urandom_range(3);
        end else if ((r == 1 || !sr_rank1) && $urandom_range(999) < sr_pct) begin
          m = mk_req(CMD_SRE, r, 0);
          m_valid = 1;
        end
      end
    end
    if (!m_valid && req.req.valid) begin
      m = req.req;
      m_valid = 1;
    end
    // Refresh engine stand-in: one REF at a time, below every PRAC request. Like the real engine
    // it asks only for a rank that the manager saw awake in the previous cycle, so a rank
    // woken by PDX has its RFMab request up no later than the REF.
    if (fake_refresh && !fake_ref.valid && $urandom_range(999) < ref_pct) begin
      fake_ref = mk_req($urandom_range(1) ? CMD_REFAB : CMD_REFSB, $urandom_range(ranks - 1),
                        $urandom_range(1));
      fake_ref.drain = fake_ref.cmd == CMD_REFAB;
    end
    if (fake_ref.valid && (pwr_m[fake_ref.rank] != PWR_AWAKE || pwr_ref[fake_ref.rank] != PWR_AWAKE))
      fake_ref.valid = 0;
    if (!m_valid && fake_ref.valid) begin
      m = fake_ref;
      m_valid = 1;
    end

    // column slot
    if (traffic_on && $urandom_range(99) < col_pct) begin
      int r = $urandom_range(ranks - 1);
      int b = $urandom_range(BANKS - 1);
      bit wr = $urandom_range(1);
      bit auto_pre = $urandom_range(3) == 0;
      bit drained = m_valid && m.drain && m.rank == RANK_W'(r);
      bit blocked = wr ? gate.wr_block[r] : gate.rd_block[r];
      if (open[r][b] && pwr_m[r] == PWR_AWAKE && !blocked && !drained && !rank_after_maint(r)) begin
        p = first_phase(max2(col_ok[r][b], rank_ok[r]), taken, 1);
        if (p >= 0) begin
          is[0].cmd.valid = 1;
          is[0].cmd.phase = PHASE_W'(p);
          is[0].cmd.cmd = wr ? (auto_pre ? CMD_WRA : CMD_WR) : (auto_pre ? CMD_RDA : CMD_RD);
          is[0].cmd = set_bank(is[0].cmd, r, b);
          taken[p] = 1;
          taken[p+1] = 1;
          col_rank_used[r] = 1;
        end
      end
    end

    // row slot: maintenance first
    if (m_valid && !col_rank_used[m.rank]) begin
      int r = m.rank;
      tmc_cmd_e c = m.cmd;
      longint e = NEVER;
      if (m.drain && !rank_closed(r) && c != CMD_PREAB) c = CMD_PREAB;
      // the subchannel holds a REFab back from the Alert edge until the PRAC request can reach
      // the issue stage
      if (c == CMD_REFAB && (abo_start[r] || abo_start_d1[r])) c = CMD_NOP;
      unique case (c)
        CMD_PREAB: e = rank_pre_ready(r);
        CMD_RFMAB, CMD_REFAB: if (rank_closed(r)) e = rank_act_ready(r);
        CMD_REFSB: begin
          // the refresh engine closes the banks of a same-bank refresh one by one
          e = rank_ok[r];
          for (int b = 0; b < BANKS; b++) begin
            if (b / 8 == int'(m.ba)) begin
              if (open[r][b] && c == CMD_REFSB) begin
                c = CMD_PREPB;
                e = max2(rank_ok[r], pre_ok[r][b]);
                m_bg = BG_W'(b % 8);
              end
              if (c == CMD_REFSB) e = max2(e, act_ok[r][b]);
            end
          end
        end
        CMD_PDE, CMD_SRE: e = rank_act_ready(r);
        CMD_NOP: e = NEVER;
        default: e = rank_ok[r];
      endcase
      if (pwr_m[r] != PWR_AWAKE && !(c inside {CMD_PDX, CMD_SRX})) e = NEVER;
      if (c != CMD_PREPB && last_cmd[r] == cycle - 1) e = NEVER;
      if (c == CMD_PREPB && (rank_after_maint(r) || pre_gated(r, m, m_valid))) e = NEVER;
      p = e == NEVER ? -1 : first_phase(e, taken, 0);
      if (p >= 0) begin
        is[1].cmd.valid = 1;
        is[1].cmd.phase = PHASE_W'(p);
        is[1].cmd.cmd = c;
        is[1].cmd.rank = RANK_W'(r);
        is[1].cmd.ba = m.ba;
        if (c == CMD_PREPB) is[1].cmd.bg = m_bg;
      end
    end

    // row slot: a PREpb close to a deadline
    if (!is[1].cmd.valid && traffic_on && prepb_near > 0) begin
      for (int r = 0; r < ranks && !is[1].cmd.valid; r++) begin
        int b = first_open(r);
        if (b >= 0 && ref_need[r] > 0 && !ref_first[r] && ref_deadline[r] - 8 * cycle <= prepb_near &&
            pwr_m[r] == PWR_AWAKE && !rank_after_maint(r) && !pre_gated(r, m, m_valid)) begin
          p = first_phase(max2(pre_ok[r][b], rank_ok[r]), taken, 0);
          if (p >= 0) begin
            is[1].cmd.valid = 1;
            is[1].cmd.phase = PHASE_W'(p);
            is[1].cmd.cmd = CMD_PREPB;
            is[1].cmd = set_bank(is[1].cmd, r, b);
            prepb_drained++;
          end
        end
      end
    end

    // row slot: ACT or PRE from traffic
    if (!is[1].cmd.valid && traffic_on) begin
      int r = $urandom_range(ranks - 1);
      int b = $urandom_range(BANKS - 1);
      int port = $urandom_range(NUM_PORTS - 1);
      // scrub ACTs carry port 0, as the scrubber's requests do, and no budget applies to them
      // drawn only when scrubbing is on, so other tests keep their random sequence
      bit scrub = scrub_pct != 0 && $urandom_range(99) < scrub_pct;
      bit held = m_valid && (m.drain || m.block_act) && m.rank == RANK_W'(r);
      bit [BANK_IDX_W-1:0] bi = {RANK_W'(r), BG_W'(b % 8), BA_W'(b / 8)};
      if (pwr_m[r] == PWR_AWAKE && !rank_after_maint(r)) begin
        if (!open[r][b] && $urandom_range(99) < act_pct && !held && !act_gated(r, bi, port, scrub)) begin
          p = first_phase(max2(act_ok[r][b], rank_ok[r]), taken, 1);
          if (p >= 0) begin
            is[1].cmd.valid = 1;
            is[1].cmd.phase = PHASE_W'(p);
            is[1].cmd.cmd = CMD_ACT;
            is[1].cmd = set_bank(is[1].cmd, r, b);
            act_port = scrub ? '0 : PORT_W'(port);
            act_scrub = scrub;
            if (scrub && thr_on) scrub_acts_throttled++;
            if (scrub && gate.port_act_block[0]) scrub_acts_blocked++;
          end
        end else if (open[r][b] && $urandom_range(99) < pre_pct && !pre_gated(r, m, m_valid)) begin
          p = first_phase(max2(pre_ok[r][b], rank_ok[r]), taken, 0);
          if (p >= 0) begin
            is[1].cmd.valid = 1;
            is[1].cmd.phase = PHASE_W'(p);
            is[1].cmd.cmd = CMD_PREPB;
            is[1].cmd = set_bank(is[1].cmd, r, b);
          end
        end
      end
    end

    if (is[1].cmd.valid && fake_ref.valid && is[1].cmd.cmd == fake_ref.cmd &&
        is[1].cmd.rank == fake_ref.rank)
      fake_ref.valid = 0;
    spill = is[1].cmd.valid && is[1].cmd.phase == 7 && is_two_ck(is[1].cmd.cmd) ||
      is[0].cmd.valid && is[0].cmd.phase == 7;
    issue = is;
  endtask

  // bank and rank state after the commands of this cycle
  task automatic apply_issue();
    for (int s = 0; s < NUM_SLOTS; s++) begin
      tmc_phy_cmd_t c = issue[s].cmd;
      longint t = 8 * cycle + c.phase;
      int r = c.rank;
      int b = int'(c.bg) + 8 * int'(c.ba);
      if (!c.valid) continue;
      last_cmd[r] = cycle;
      if (s == 1 && !(c.cmd inside {CMD_ACT, CMD_PREPB})) last_maint[r] = cycle;
      unique case (c.cmd)
        CMD_ACT: begin
          open[r][b] = 1;
          col_ok[r][b] = t + tim.t_rcd;
          pre_ok[r][b] = t + tim.t_ras;
          act_ok[r][b] = t + tim.t_rc;
        end
        CMD_RD, CMD_RDA: begin
          pre_ok[r][b] = max2(pre_ok[r][b], t + tim.t_rtp);
          if (c.cmd == CMD_RDA) begin
            open[r][b] = 0;
            act_ok[r][b] = max2(act_ok[r][b], pre_ok[r][b] + tim.t_rp);
          end
        end
        CMD_WR, CMD_WRA: begin
          pre_ok[r][b] = max2(pre_ok[r][b], t + tim.cwl + 8 + tim.t_wr);
          if (c.cmd == CMD_WRA) begin
            open[r][b] = 0;
            act_ok[r][b] = max2(act_ok[r][b], pre_ok[r][b] + tim.t_rp);
          end
        end
        CMD_PREPB: begin
          open[r][b] = 0;
          act_ok[r][b] = max2(act_ok[r][b], t + tim.t_rp);
        end
        CMD_PREAB: begin
          for (int k = 0; k < BANKS; k++) begin
            if (open[r][k]) act_ok[r][k] = max2(act_ok[r][k], t + tim.t_rp);
            open[r][k] = 0;
          end
        end
        CMD_RFMAB: rank_ok[r] = t + tim.t_rfm;
        CMD_REFAB: rank_ok[r] = t + tim.t_rfc;
        CMD_REFSB:
        for (int k = 0; k < BANKS; k++) if (k / 8 == int'(c.ba)) act_ok[r][k] = t + tim.t_rfcsb;
        CMD_PDE: pwr_m[r] = PWR_PD;
        CMD_SRE: begin
          pwr_m[r] = PWR_SR;
          if (xs_test) begin
            xs_state = 1;
            xs_srx_at = cycle + 40;
          end
        end
        CMD_PDX: begin
          pwr_m[r] = PWR_AWAKE;
          rank_ok[r] = t + tim.t_xp;
        end
        CMD_SRX: begin
          pwr_m[r] = PWR_AWAKE;
          rank_ok[r] = t + tim.t_xs;
          if (xs_test) begin
            xs_state = 2;
            xs_srx_ck = t;
            xs_alert_at = cycle + 1 + xs_offset;
          end
        end
        default: ;
      endcase
      if (c.cmd inside {CMD_RFMAB, CMD_REFAB, CMD_REFSB}) maint_log.push_back('{t, c.cmd, r});
    end
  endtask

  // ---------------------------------------------------------------------------------------
  // window reference, written from the rules of the ABO window
  int     ref_need[MAX_RANKS];
  int     ref_acts[MAX_RANKS];
  int     ref_limit[MAX_RANKS];
  bit     ref_first[MAX_RANKS];
  bit     ref_hold[MAX_RANKS];
  longint ref_deadline[MAX_RANKS];
  longint busy_end[MAX_RANKS];
  // Every Alert keeps its own window start, deadline, ACT count and ACT limit until the rank's
  // first RFMab after it. ref_acts and ref_deadline are the largest count and the earliest
  // deadline of them, ref_limit the smallest limit. The ACT limit and the RFM count of an Alert
  // are those of PRAC_CTRL in the cycle that sees its edge, as is prac_en, so a later write
  // applies to later Alerts only.
  typedef struct {
    longint start;
    longint deadline;
    int acts;
    int limit;
  } wait_rec_t;
  wait_rec_t ref_wait[MAX_RANKS][$];
  int     waiting_reloads;
  int     hold_reloads;
  int     reload_acts;
  bit     alert_prev;
  bit     ts_en_prev;
  longint pending_r[$];
  int     rises;
  int     events;
  int     windows;
  int     postponed;
  int     reloads;
  int     refsb_alerts;
  int     first_rfms;
  longint refsb_end[MAX_RANKS];
  int     max_acts;
  bit     act_check;
  bit     edge_clean[MAX_RANKS];
  longint pending_since[MAX_RANKS];
  int     edge_checks;
  int     edge_first;

  // DRAM reset windows of the dram_reset test, planned a window ahead so that the reference
  // knows the next cycle
  bit     dram_reset_test;
  longint reset_from;
  longint reset_to;
  bit     alert_after_reset;
  int     resets;
  int     reset_dropped;
  int     reset_ignored;
  int     after_windows;

  function automatic bit in_dram_reset(longint c);
    return dram_reset_test && c >= reset_from && c <= reset_to;
  endfunction

  // Resets are planned only while Alerts are on, so the quiet tail serves every obligation.
  function automatic void plan_dram_reset(bit enable);
    // the next reset is planned once the Alert right after the last one has had its cycle
    if (!dram_reset_test || !enable || cycle <= reset_to + 4) return;
    reset_from = cycle + $urandom_range(150, 900);
    reset_to = reset_from + $urandom_range(1, 40);
    alert_after_reset = $urandom_range(1) == 1;
    resets++;
  endfunction

  function automatic void wait_summary(int r);
    ref_acts[r] = 0;
    ref_limit[r] = 3;
    ref_deadline[r] = NEVER;
    foreach (ref_wait[r][i]) begin
      if (ref_wait[r][i].acts > ref_acts[r]) ref_acts[r] = ref_wait[r][i].acts;
      if (ref_wait[r][i].limit < ref_limit[r]) ref_limit[r] = ref_wait[r][i].limit;
      if (ref_wait[r][i].deadline < ref_deadline[r]) ref_deadline[r] = ref_wait[r][i].deadline;
    end
  endfunction

  task automatic reference_step();
    int n = pcfg.rfm_count inside {3'd1, 3'd2} ? int'(pcfg.rfm_count) : 4;
    // The bit driven here is the registered pin, and our issue slots reach the pins one cycle
    // later, so its rising edge is issue cycle R. The window opens before the commands of R.
    if (alert && !alert_prev) begin
      rises++;
      pending_r.push_back(cycle);
    end
    alert_prev = alert;
    // An Alert whose edge or reference cycle falls in a DRAM reset opens nothing.
    if (pending_r.size() > 0 && pending_r[0] == cycle) begin
      void'(pending_r.pop_front());
      if (pcfg.prac_en && (in_dram_reset(cycle) || in_dram_reset(cycle + 1))) reset_ignored++;
      else if (pcfg.prac_en) begin
        if (dram_reset_test && cycle > reset_to && cycle <= reset_to + 3) after_windows++;
        for (int r = 0; r < ranks; r++) begin
          longint s = 8 * cycle;
          if (pwr_m[r] == PWR_SR) continue;
          if (busy_end[r] > s) begin
            s = busy_end[r];
            postponed++;
          end
          if (refsb_end[r] > 8 * cycle) refsb_alerts++;
          if (ref_need[r] > 0) reloads++;
          if (ref_need[r] > 0 && !ref_first[r]) waiting_reloads++;
          if (ref_need[r] > 0 && ref_hold[r]) hold_reloads++;
          edge_clean[r] = ref_need[r] == 0;
          // a rank inside its RFM sequence stays closed to ACTs until the reloaded count is served
          ref_hold[r] = ref_hold[r] || (ref_need[r] > 0 && ref_first[r]);
          if (ref_need[r] == 0 || ref_first[r]) ref_wait[r].delete();
          ref_wait[r].push_back('{s, s + tim.t_abo, 0, int'(pcfg.act_limit)});
          ref_need[r] = n;
          ref_first[r] = 0;
          wait_summary(r);
          pending_since[r] = cycle;
          if (trace_from >= 0) begin
            $display("cycle %0d: window of rank %0d, deadline %0d, busy to %0d", cycle, r,
                     ref_deadline[r], busy_end[r]);
          end
          windows++;
        end
      end
    end

    // With +act_check, the ACT gate as the issue stage applies it (with its own ACT of the
    // previous cycle counted) must be closed exactly when the window already holds the limit,
    // from the cycle the window opens, as long as the deadline is far and no RFMab has gone.
    if (act_check) begin
      for (int r = 0; r < ranks; r++) begin
        longint far = max2(tim.t_ras + tim.t_rp, tim.t_rc) + 160;
        if (ref_need[r] > 0 && edge_clean[r] && !ref_first[r] && !ref_hold[r] &&
            ref_deadline[r] - 8 * cycle > far) begin
          bit gated = gate.act_block[r] || (prev_act_to(r) && gate.act_block_next[r]);
          bit want = ref_acts[r] >= ref_limit[r];
          edge_checks++;
          if (ref_acts[r] == 0 && pending_since[r] == cycle) edge_first++;
          if (gated != want) begin
            fail($sformatf("rank %0d ACT gate %0b with %0d ACTs in the window, limit %0d", r,
                           gated, ref_acts[r], ref_limit[r]));
          end
        end
      end
    end

    // commands of this cycle
    for (int s = 0; s < NUM_SLOTS; s++) begin
      tmc_phy_cmd_t c = issue[s].cmd;
      longint t = 8 * cycle + c.phase;
      int r = c.rank;
      if (!c.valid) continue;
      if (c.cmd == CMD_ACT && ref_need[r] > 0) begin
        if (ref_first[r] || ref_hold[r]) fail($sformatf("ACT to rank %0d inside its RFM sequence", r));
        if (ref_wait[r].size() > 1) reload_acts++;
        foreach (ref_wait[r][i]) begin
          if (t < ref_wait[r][i].start) continue;
          ref_wait[r][i].acts++;
          if (ref_wait[r][i].acts > ref_wait[r][i].limit)
            fail($sformatf("ACT %0d to rank %0d from CK %0d before the first RFMab, limit %0d",
                           ref_wait[r][i].acts, r, ref_wait[r][i].start, ref_wait[r][i].limit));
        end
        wait_summary(r);
        if (ref_acts[r] > max_acts) max_acts = ref_acts[r];
      end
      // With neither RAA nor timing-safe mode every RFMab answers an Alert, so no window gets
      // more than its own N. A cadence request may still issue in the cycle that clears ts_en.
      if (c.cmd == CMD_RFMAB && ref_need[r] == 0 && !pcfg.raa_en && !pcfg.ts_en && !ts_en_prev)
        fail($sformatf("RFMab to rank %0d with no open obligation", r));
      if (c.cmd == CMD_RFMAB && ref_need[r] > 0) begin
        if (!ref_first[r]) begin
          first_rfms++;
          foreach (ref_wait[r][i]) begin
            if (t > ref_wait[r][i].deadline)
              fail($sformatf("first RFMab to rank %0d at CK %0d, deadline %0d of the window from CK %0d",
                             r, t, ref_wait[r][i].deadline, ref_wait[r][i].start));
          end
        end
        ref_first[r] = 1;
        ref_wait[r].delete();
        ref_need[r]--;
        if (ref_need[r] == 0) begin
          ref_first[r] = 0;
          ref_hold[r] = 0;
        end
      end
      if (c.cmd == CMD_RFMAB) busy_end[r] = t + tim.t_rfm;
      if (c.cmd == CMD_REFAB) busy_end[r] = t + tim.t_rfc;
      if (c.cmd == CMD_SRX) busy_end[r] = t + tim.t_xs;
      if (c.cmd == CMD_REFSB) refsb_end[r] = t + tim.t_rfcsb;
    end

    // A DRAM reset drops every obligation, and in its second cycle the request and the gates
    // are clear. The RAA request may stay one cycle more.
    if (in_dram_reset(cycle)) begin
      for (int r = 0; r < ranks; r++) begin
        if (ref_need[r] > 0) reset_dropped++;
        ref_need[r] = 0;
        ref_acts[r] = 0;
        ref_first[r] = 0;
        ref_hold[r] = 0;
        ref_wait[r].delete();
      end
      if (obligation != 0) fail("obligation shown while the DRAM reset is asserted");
      if (in_dram_reset(cycle - 1) && (gate.act_block != 0 || gate.act_block_next != 0 ||
          gate.rd_block != 0 || gate.wr_block != 0 || gate.bank_act_block != 0))
        fail("ACT or column gate closed in the second cycle of a DRAM reset");
      if (in_dram_reset(cycle - 2) && req.req.valid)
        fail($sformatf("%s request in the third cycle of a DRAM reset", req.req.cmd.name()));
    end

    // a rank the request drains is closed to PREpb in every cycle, not only in its own turn
    if (req.req.valid && req.req.drain && req.pri == MPRI_ABO && !gate.pre_block[req.req.rank])
      fail($sformatf("rank %0d drained without its precharge gate", req.req.rank));
    // the manager sees the last RFMab of a sequence a cycle late and registers the gate
    for (int r = 0; r < ranks; r++) begin
      need_clear[r] = ref_need[r] == 0 ? need_clear[r] + 1 : 0;
      if (gate.pre_block[r] && need_clear[r] > 2 && !pcfg.ts_en)
        fail($sformatf("precharge gate of rank %0d closed with no obligation", r));
    end

    for (int r = 0; r < ranks; r++) begin
      if (ref_need[r] > 0 && !ref_first[r] && ref_deadline[r] < 8 * (cycle + 1)) begin
        fail($sformatf("no RFMab to rank %0d by CK %0d", r, ref_deadline[r]));
        ref_first[r] = 1;
      end
      if (ref_need[r] > 0 && !obligation[r]) fail($sformatf("obligation of rank %0d not shown", r));
      if (ref_need[r] > 0 && pwr_m[r] == PWR_SR) fail($sformatf("rank %0d entered self-refresh with an obligation", r));
    end

    if (alert_event) events++;
    ts_en_prev = pcfg.ts_en;
  endtask

  // ---------------------------------------------------------------------------------------
  // RAA and throttle references
  int raa_cnt[NUM_BANKS];
  int raa_requests;
  int raa_pulses_exp;
  int raa_pulses;
  int raa_blocked_cycles;

  bit raa_need_prev[MAX_RANKS];
  bit raa_rfm_prev[MAX_RANKS];
  int raa_cnt_seen[NUM_BANKS];

  task automatic raa_step();
    bit need[MAX_RANKS];
    bit need_seen[MAX_RANKS];
    bit rfm_now[MAX_RANKS];
    // Gates seen in this cycle come from the counts before the previous cycle, whose commands
    // the manager has not seen yet. The request comes from the counts a cycle earlier still,
    // and is withdrawn in the second cycle after an RFMab to its rank.
    for (int b = 0; b < NUM_BANKS; b++) begin
      bit exp_block = pcfg.raa_en && raa_cnt_seen[b] >= int'(pcfg.raa_mmt);
      if (gate.bank_act_block[b] != exp_block)
        fail($sformatf("bank %0d ACT block %0b, count %0d", b, gate.bank_act_block[b],
                       raa_cnt_seen[b]));
      if (exp_block) raa_blocked_cycles++;
      if (pcfg.raa_en && raa_cnt[b] >= int'(pcfg.raa_imt)) need[b/BANKS_PER_RANK] = 1;
      if (pcfg.raa_en && raa_cnt_seen[b] >= int'(pcfg.raa_imt)) need_seen[b/BANKS_PER_RANK] = 1;
    end
    // the counts a DRAM reset clears include the commands the manager sees in its first cycle
    if (in_dram_reset(cycle)) raa_cnt = '{default: 0};
    raa_cnt_seen = raa_cnt;
    for (int s = 0; s < NUM_SLOTS; s++) begin
      if (issue_r[s].cmd.valid && issue_r[s].cmd.cmd == CMD_RFMAB) rfm_now[issue_r[s].cmd.rank] = 1;
    end
    for (int r = 0; r < ranks; r++) begin
      if (raa_need_prev[r] && !raa_rfm_prev[r] && pwr[r] == PWR_AWAKE && !pcfg.ts_en &&
          !(req.req.valid && req.pri inside {MPRI_ABO, MPRI_CADENCE})) begin
        raa_requests++;
        if (!(req.req.valid && req.pri == MPRI_RAA && req.req.cmd == CMD_RFMAB))
          fail($sformatf("no RAA request for rank %0d", r));
      end
    end
    if (raa_rfm) raa_pulses++;
    for (int s = 0; s < NUM_SLOTS; s++) begin
      tmc_phy_cmd_t c = issue[s].cmd;
      if (!c.valid) continue;
      if (c.cmd == CMD_RFMAB && need[c.rank]) raa_pulses_exp++;
      for (int b = 0; b < NUM_BANKS; b++) begin
        bit same_rank = b / BANKS_PER_RANK == int'(c.rank);
        int bb = b % BANKS_PER_RANK;
        if (!pcfg.raa_en || !same_rank) continue;
        if (c.cmd == CMD_ACT && bb == {c.bg, c.ba}) raa_cnt[b] = raa_cnt[b] == 2047 ? 2047 : raa_cnt[b] + 1;
        if (c.cmd == CMD_RFMAB) raa_cnt[b] = raa_cnt[b] > int'(pcfg.raa_rfm_dec) ? raa_cnt[b] - int'(pcfg.raa_rfm_dec) : 0;
        if (c.cmd == CMD_REFAB || (c.cmd == CMD_REFSB && bb % 4 == int'(c.ba)))
          raa_cnt[b] = raa_cnt[b] > int'(pcfg.raa_ref_dec) ? raa_cnt[b] - int'(pcfg.raa_ref_dec) : 0;
      end
    end
    raa_need_prev = need_seen;
    raa_rfm_prev  = rfm_now;
  endtask

  longint thr_start;
  int thr_alerts_now;
  bit thr_on;
  bit thr_ahead;
  int thr_spent[NUM_PORTS];
  int thr_acts_first;
  int thr_acts_before;
  int thr_intervals_on;
  int thr_blocked;
  int thr_on_pulses;
  int thr_on_exp;
  int scrub_pct;
  int scrub_acts_throttled;
  int scrub_acts_blocked;

  // Intervals are counted in cycles on the slots, so an ACT belongs to the interval of the
  // cycle in which the manager sees it, and an Alert to the interval of its reference cycle,
  // the cycle after the manager sees its edge. The gates seen in cycle c are for an ACT picked
  // in c, which is on the slots in c + 1.
  task automatic throttle_step();
    longint len = longint'(pcfg.thr_interval == 0 ? 20'd1 : pcfg.thr_interval);
    longint pos;
    bit last;
    bit next_last;
    bit after;
    bit rise_now = alert && !alert_prev;
    if (!pcfg.thr_en) return;
    pos = (cycle - thr_start) % len;
    last = pos == len - 1;
    next_last = pos == len - 2 || len == 1;
    if (throttled != thr_on) fail($sformatf("throttled %0b, expected %0b", throttled, thr_on));
    for (int p = 0; p < NUM_PORTS; p++) begin
      int spent = last ? 0 : thr_spent[p];
      bit on = last ? thr_ahead : thr_on;
      bit exp = on && spent >= int'(pcfg.thr_budget);
      // our ACT now on the slots belongs to the old interval when the next cycle starts one
      bit exp_next = on && (last ? spent : spent + 1) >= int'(pcfg.thr_budget);
      if (gate.port_act_block[p] != exp)
        fail($sformatf("port %0d block %0b, spent %0d", p, gate.port_act_block[p], spent));
      if (gate.port_act_block_next[p] != exp_next)
        fail($sformatf("port %0d block after one more ACT %0b, spent %0d", p,
                       gate.port_act_block_next[p], spent));
      if (exp) thr_blocked++;
    end
    if (throttle_on) thr_on_pulses++;
    if (issue_r[1].cmd.valid && issue_r[1].cmd.cmd == CMD_ACT && !act_scrub_r) begin
      if (thr_on && thr_spent[act_port_r] >= int'(pcfg.thr_budget))
        fail($sformatf("ACT %0d of port %0d in a throttled interval, budget %0d",
                       thr_spent[act_port_r] + 1, act_port_r, pcfg.thr_budget));
      thr_spent[act_port_r]++;
      if (thr_on && pos == 0) thr_acts_first++;
      if (thr_ahead && !thr_on && last) thr_acts_before++;
    end
    if (rise_now) thr_alerts_now++;
    after = thr_ahead;
    if (next_last) begin
      after = thr_alerts_now > int'(pcfg.thr_alerts);
      thr_alerts_now = 0;
    end
    if (last) begin
      if (thr_ahead && !thr_on) thr_on_exp++;
      if (thr_ahead) thr_intervals_on++;
      thr_spent = '{default: 0};
    end
    thr_on = thr_ahead;
    thr_ahead = after;
  endtask

  // ---------------------------------------------------------------------------------------
  // stimulus
  int alert_hold;
  int alert_gap;
  int trace_from = -1;
  bit cut_short;
  int trace_to = -1;

  // Scripted Alerts (+alert_script). With "second", a second Alert comes while the first still
  // waits for its RFMab. With "third", a second one comes just after a rank's first RFMab and a
  // third (sometimes a fourth) before the next RFMab. With "intervals", each throttle interval
  // gets three Alerts (the last at its last cycle) or at most two (at its first and last
  // cycles), by reference cycle.
  string  alert_script;
  int     script_state;
  longint script_at;
  longint script_interval;
  bit     script_busy;

  function automatic bit script_fire();
    bit idle = 1;
    bit first_seen = 0;
    int window_cycles = int'(tim.t_abo / 8);
    int rfm_cycles = int'(tim.t_rfm / 8);
    for (int r = 0; r < ranks; r++) begin
      if (ref_need[r] > 0) idle = 0;
      if (ref_first[r]) first_seen = 1;
    end
    if (alert_script == "intervals") begin
      longint len = longint'(pcfg.thr_interval == 0 ? 20'd1 : pcfg.thr_interval);
      longint pos = (cycle + 1 - thr_start) % len;
      longint k = (cycle + 1 - thr_start) / len;
      if (k != script_interval) begin
        script_interval = k;
        script_busy = $urandom_range(1);
      end
      if (script_busy) return pos == 2 || pos == len / 2 || pos == len - 1;
      return (pos == 0 || pos == len - 1) && $urandom_range(1) == 1;
    end
    unique case (script_state)
      0: begin
        if (idle) begin
          script_at = cycle + $urandom_range(10, 60);
          script_state = 1;
        end
        return 0;
      end
      1: begin
        if (cycle < script_at) return 0;
        script_at = cycle + $urandom_range(2, window_cycles - 4);
        script_state = alert_script == "second" ? 4 : 2;
        return 1;
      end
      2: begin
        if (first_seen) begin
          script_at = cycle + $urandom_range(0, 3);
          script_state = 3;
        end
        return 0;
      end
      3: begin
        if (cycle < script_at) return 0;
        script_at = cycle + $urandom_range(2, rfm_cycles - 4);
        script_state = 4;
        return 1;
      end
      4: begin
        if (cycle < script_at) return 0;
        script_at = cycle + $urandom_range(2, rfm_cycles - 4);
        script_state = alert_script == "third" && $urandom_range(1) == 1 ? 5 : 0;
        return 1;
      end
      default: begin
        if (cycle < script_at) return 0;
        script_state = 0;
        return 1;
      end
    endcase
  endfunction

  // PRAC_CTRL written inside Alert windows (+ctrl=lower, raise, count or ts_off). Each episode
  // starts on an idle subchannel with its base settings, raises one Alert and writes PRAC_CTRL
  // either a chosen number of cycles after the cycle that sees the edge or once a window holds
  // a chosen number of ACTs. With lower and raise a second Alert sometimes follows the write
  // while the first still waits for its RFMab, so that one kept count stands for two limits.
  //   lower:  limit 3, then a limit of at most the ACTs taken, or earlier a smaller one
  //   raise:  limit 0, then 1 to 3
  //   count:  any limit and RFM count, then another RFM count
  //   ts_off: timing-safe mode with limit 3, then PRAC_CTRL 0x100 (timing-safe mode and PRAC
  //           off, limit 0, count 1) after one or two ACTs
  string  ctrl_mode;
  int     ctrl_state;
  longint ctrl_at;
  longint ctrl_edge = -10;
  int     ctrl_offset;
  int     ctrl_acts;
  int     ctrl_new;
  bit     ctrl_second;
  int     ctrl_episodes;
  int     ctrl_writes_waiting;
  int     ctrl_writes_next;
  int     ctrl_seconds;

  function automatic bit ctrl_idle();
    for (int r = 0; r < ranks; r++) if (ref_need[r] > 0) return 0;
    return 1;
  endfunction

  function automatic bit ctrl_waiting();
    for (int r = 0; r < ranks; r++) if (ref_need[r] > 0 && !ref_first[r]) return 1;
    return 0;
  endfunction

  function automatic int ctrl_most_acts();
    int most = 0;
    for (int r = 0; r < ranks; r++)
      if (ref_need[r] > 0 && !ref_first[r] && ref_acts[r] > most) most = ref_acts[r];
    return most;
  endfunction

  function automatic void ctrl_write();
    if (ctrl_waiting()) ctrl_writes_waiting++;
    if (cycle == ctrl_edge + 1) ctrl_writes_next++;
    if (ctrl_mode == "lower" || ctrl_mode == "raise") begin
      pcfg.act_limit = 2'(ctrl_new);
    end else if (ctrl_mode == "count") begin
      pcfg.rfm_count = 3'(ctrl_new);
    end else begin
      pcfg.prac_en = 0;
      pcfg.ts_en = 0;
      pcfg.rfm_count = 3'd1;
      pcfg.act_limit = 2'd0;
    end
  endfunction

  // the write of the episode, once its cycle or its ACT count is reached
  function automatic void ctrl_try_write();
    if (ctrl_offset >= 0 ? cycle < ctrl_edge + ctrl_offset :
        cycle == ctrl_edge || (ctrl_waiting() && ctrl_most_acts() < ctrl_acts))
      return;
    ctrl_write();
    ctrl_at = cycle + $urandom_range(2, 6);
    if (ctrl_at < ctrl_edge + 3) ctrl_at = ctrl_edge + 3;
    ctrl_state = ctrl_second ? 3 : 0;
  endfunction

  function automatic void ctrl_step(bit enable);
    // every Alert is high for two cycles
    alert = cycle == ctrl_edge + 1;
    unique case (ctrl_state)
      0: begin
        if (!enable || !ctrl_idle()) return;
        pcfg.rfm_count = 3'($urandom_range(2) == 0 ? 1 : $urandom_range(1) ? 2 : 4);
        pcfg.act_limit = ctrl_mode == "raise" ? 2'd0 : ctrl_mode == "count" ?
          2'($urandom_range(3)) : 2'd3;
        if (ctrl_mode == "ts_off") begin
          pcfg.prac_en = 1;
          pcfg.ts_en = 1;
        end
        // past the tRFM of the last RFMab, so that the rank has rows open again
        ctrl_at = cycle + longint'((tim.t_rfm + 7) / 8) + $urandom_range(10, 60);
        ctrl_state = 1;
      end
      1: begin
        if (cycle < ctrl_at) return;
        alert = 1;
        ctrl_edge = cycle;
        ctrl_episodes++;
        ctrl_acts = -1;
        ctrl_offset = -1;
        ctrl_second = (ctrl_mode == "lower" || ctrl_mode == "raise") && $urandom_range(1) == 1;
        if (ctrl_mode == "lower") begin
          if ($urandom_range(3) == 0) begin
            ctrl_offset = $urandom_range(2);
            ctrl_new = $urandom_range(2);
          end else begin
            ctrl_acts = $urandom_range(1, 2);
            ctrl_new = $urandom_range(ctrl_acts);
          end
        end else if (ctrl_mode == "raise") begin
          ctrl_offset = $urandom_range(3) == 0 ? $urandom_range(2) : $urandom_range(1, 8);
          ctrl_new = $urandom_range(1, 3);
        end else if (ctrl_mode == "count") begin
          // 3 behaves as 4
          int old_n = pcfg.rfm_count inside {3'd1, 3'd2} ? int'(pcfg.rfm_count) : 4;
          int choice[3] = old_n == 1 ? '{2, 4, 3} : old_n == 2 ? '{1, 4, 3} : '{1, 2, 1};
          ctrl_offset = $urandom_range(2) == 0 ? $urandom_range(3) : 1;
          ctrl_new = choice[$urandom_range(2)];
        end else begin
          ctrl_acts = $urandom_range(1, 2);
        end
        ctrl_state = 2;
        // a write in the cycle that sees the edge applies to this Alert
        ctrl_try_write();
      end
      2: ctrl_try_write();
      3: begin
        if (cycle < ctrl_at) return;
        if (ctrl_waiting()) ctrl_seconds++;
        alert = 1;
        ctrl_edge = cycle;
        ctrl_state = 4;
      end
      default: ctrl_state = 0;
    endcase
  endfunction

  task automatic drive_alert(bit enable);
    if (ctrl_mode != "") begin
      ctrl_step(enable);
      return;
    end
    if (xs_test) begin
      alert = cycle >= xs_alert_at && cycle < xs_alert_at + 2;
      return;
    end
    if (ts_script) begin
      ts_script_step();
      return;
    end
    if (alert_script != "") begin
      if (alert_hold > 0) begin
        alert_hold--;
        alert = 0;
      end else begin
        alert = enable && script_fire();
        if (alert) alert_hold = 1;
      end
      return;
    end
    if (enable && dram_reset_test && alert_after_reset && cycle == reset_to + 1) begin
      alert = 1;
      alert_hold = 3;
      alert_gap = 2;
    end else if (alert_hold > 0) begin
      alert_hold--;
      alert = alert_hold > 0;
    end else if (alert_gap > 0) begin
      alert_gap--;
      alert = 0;
    end else if (enable && $urandom_range(999) < alert_pct) begin
      alert = 1;
      alert_hold = $urandom_range(1, 6);
      alert_gap = $urandom_range(1, 3);
    end else begin
      alert = 0;
    end
  endtask

  task automatic model_reset();
    for (int r = 0; r < MAX_RANKS; r++) begin
      for (int b = 0; b < BANKS; b++) begin
        open[r][b] = 0;
        act_ok[r][b] = 0;
        pre_ok[r][b] = 0;
        col_ok[r][b] = 0;
      end
      rank_ok[r] = 0;
      pwr_m[r] = PWR_AWAKE;
      pwr_prev[r] = PWR_AWAKE;
      pwr_ref[r] = PWR_AWAKE;
      ref_need[r] = 0;
      ref_acts[r] = 0;
      ref_first[r] = 0;
      ref_hold[r] = 0;
      ref_wait[r].delete();
      busy_end[r] = 0;
      refsb_end[r] = 0;
      wake_delay[r] = 0;
      last_cmd[r] = -10;
      last_maint[r] = -10;
      need_clear[r] = 0;
    end
    raa_cnt = '{default: 0};
    raa_cnt_seen = '{default: 0};
    raa_need_prev = '{default: 0};
    raa_rfm_prev = '{default: 0};
    pending_r.delete();
    maint_log.delete();
    alert_prev = 0;
    ts_en_prev = pcfg.ts_en;
    alert_hold = 0;
    alert_gap = 0;
    spill = 0;
    fake_ref = '0;
    rises = 0;
    events = 0;
  endtask

  // One run: reset, then `n` cycles with Alerts and traffic, then a quiet tail. Returns the
  // cycle at which the first cycle after reset started.
  task automatic run(int n, bit alerts, int tail, output longint start);
    rst_n = 0;
    alert = 0;
    issue = '0;
    act_port = '0;
    act_scrub = 0;
    model_reset();
    dram_reset = 0;
    reset_to = -1;
    repeat (3) @(posedge clk);
    @(negedge clk);
    rst_n = 1;
    start = cycle + 1;
    thr_start = cycle + 1;
    thr_on = 0;
    thr_ahead = 0;
    thr_alerts_now = 0;
    thr_spent = '{default: 0};
    for (int i = 0; i < n + tail; i++) begin
      @(negedge clk);
      for (int r = 0; r < MAX_RANKS; r++) begin
        pwr_ref[r]  = pwr[r];
        pwr[r]      = pwr_prev[r];
        pwr_prev[r] = pwr_m[r];
      end
      plan_dram_reset(alerts && i < n);
      dram_reset = in_dram_reset(cycle);
      drive_alert(alerts && i < n);
      // let the gates follow the new Alert bit
      #1;
      traffic_on = 1;
      // the sequencer holds the slots during a DRAM reset
      if (dram_reset) issue = '0;
      else build_issue();
      if (trace_from >= 0 && i >= trace_from && i <= trace_to) $write("cycle %0d, ", cycle);
      if (trace_from >= 0 && i >= trace_from && i <= trace_to)
        $display("%0d: req v%0b %s r%0d d%0b pri %0d gate a%b r%b w%b | s0 %0b %s r%0d p%0d | s1 %0b %s r%0d p%0d",
                 i, req.req.valid, req.req.cmd.name(), req.req.rank, req.req.drain, req.pri,
                 gate.act_block, gate.rd_block, gate.wr_block, issue[0].cmd.valid,
                 issue[0].cmd.cmd.name(), issue[0].cmd.rank, issue[0].cmd.phase, issue[1].cmd.valid,
                 issue[1].cmd.cmd.name(), issue[1].cmd.rank, issue[1].cmd.phase);
      throttle_step();
      raa_step();
      reference_step();
      apply_issue();
    end
    @(negedge clk);
    issue = '0;
    // the event of an edge in the last cycle
    if (alert_event) events++;
    if (!cut_short) begin
      for (int r = 0; r < ranks; r++) begin
        if (ref_need[r] > 0) fail($sformatf("rank %0d still owes %0d RFMab at the end", r, ref_need[r]));
      end
    end
    @(posedge clk);
    #1;
    if (alert_count != 32'(rises)) fail($sformatf("Alert count %0d, expected %0d", alert_count, rises));
    if (events != rises) fail($sformatf("%0d Alert events for %0d Alerts", events, rises));
  endtask

  // ---------------------------------------------------------------------------------------
  initial begin
    longint start;
    if (!$value$plusargs("test=%s", test_name)) test_name = "window";
    if (!$value$plusargs("tim=%s", tim_name)) tim_name = "7600";
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    if (!$value$plusargs("cycles=%d", cycles)) cycles = 20000;
    if (!$value$plusargs("ranks=%d", ranks)) ranks = 2;
    if (!$value$plusargs("alert_pct=%d", alert_pct)) alert_pct = 8;
    if (!$value$plusargs("col_pct=%d", col_pct)) col_pct = 70;
    if (!$value$plusargs("act_pct=%d", act_pct)) act_pct = 60;
    if (!$value$plusargs("pre_pct=%d", pre_pct)) pre_pct = 30;
    if (!$value$plusargs("ref_pct=%d", ref_pct)) ref_pct = 10;
    if (!$value$plusargs("pd_pct=%d", pd_pct)) pd_pct = 0;
    if (!$value$plusargs("sr_pct=%d", sr_pct)) sr_pct = 0;
    if (!$value$plusargs("scrub_pct=%d", scrub_pct)) scrub_pct = 0;
    if (!$value$plusargs("prepb_near=%d", prepb_near)) prepb_near = 0;
    prepb_drained = 0;
    scrub_acts_throttled = 0;
    scrub_acts_blocked = 0;
    sr_rank1 = $test$plusargs("sr_rank1");
    act_check = $test$plusargs("act_check");
    if (!$value$plusargs("alert_script=%s", alert_script)) alert_script = "";
    script_state = 0;
    script_interval = -1;
    void'($value$plusargs("trace_from=%d", trace_from));
    void'($value$plusargs("trace_to=%d", trace_to));
    void'($urandom(seed));
    errors = 0;
    cycle = 0;
    set_timing(tim_name);
    begin
      int v;
      if ($value$plusargs("t_abo=%d", v)) tim.t_abo = TIM_W'(v);
    end
    cfg = '0;
    cfg.two_ranks = ranks == 2;
    pcfg = '0;
    pcfg.prac_en = 1;
    begin
      int v;
      pcfg.rfm_count = $value$plusargs("count=%d", v) ? 3'(v) : 3'd4;
      pcfg.act_limit = $value$plusargs("limit=%d", v) ? 2'(v) : 2'd3;
    end
    fake_refresh = !$test$plusargs("no_refresh");
    for (int r = 0; r < MAX_RANKS; r++) pwr[r] = PWR_AWAKE;

    if (test_name == "window") begin
      run(cycles, 1, 2000, start);
      if (windows == 0 || first_rfms == 0) fail("no window was exercised");
      if ($test$plusargs("need_postpone") && postponed == 0) fail("no Alert inside tRFC or tRFM");
      if ($test$plusargs("need_refsb") && refsb_alerts == 0) fail("no Alert inside tRFCsb");
      if ($test$plusargs("need_reload") && reloads == 0) fail("no second Alert inside a sequence");
      if (pcfg.act_limit != 0 && max_acts == 0) fail("no ACT was counted inside a window");
      if (act_check && (edge_checks == 0 || edge_first == 0)) fail("no ACT gate checked at a window start");
      if (prepb_near > 0) begin
        $display("PREpb close to a deadline %0d", prepb_drained);
        if (prepb_drained == 0) fail("no PREpb close to a deadline");
      end
      if (act_check) $display("%0d ACT gate checks, %0d in the cycle a window opened", edge_checks, edge_first);
      if (alert_script != "") begin
        $display("reloads while a first RFMab was due %0d, with ACTs after them %0d, reloads while held %0d",
                 waiting_reloads, reload_acts, hold_reloads);
        if (alert_script == "second" && (waiting_reloads == 0 || (pcfg.act_limit != 0 && reload_acts == 0)))
          fail("no ACT after a second Alert while the first waited for its RFMab");
        if (alert_script == "third" && hold_reloads == 0)
          fail("no Alert while a reloaded sequence was held");
      end
      begin
        int refs[3] = '{0, 0, 0};
        foreach (maint_log[i]) refs[maint_log[i].cmd == CMD_RFMAB ? 0 : maint_log[i].cmd == CMD_REFAB ? 1 : 2]++;
        $display("windows %0d, postponed %0d, inside tRFCsb %0d, reloads %0d, most ACTs %0d, RFMab %0d, REFab %0d, REFsb %0d",
                 windows, postponed, refsb_alerts, reloads, max_acts, refs[0], refs[1], refs[2]);
      end
    end else if (test_name == "ctrl") begin
      if (!$value$plusargs("ctrl=%s", ctrl_mode)) ctrl_mode = "lower";
      // timing-safe mode with its first point beyond the run
      pcfg.ts_period = 16'd60000;
      pcfg.ts_lead = 12'd100;
      pcfg.ts_ref_every = 4'd1;
      ctrl_state = 0;
      run(cycles, 1, 2000, start);
      $display("ctrl %s: episodes %0d, writes while a window waited %0d, writes in the cycle after the edge %0d, second Alerts %0d, most ACTs %0d, %0d ACT gate checks",
               ctrl_mode, ctrl_episodes, ctrl_writes_waiting, ctrl_writes_next, ctrl_seconds, max_acts,
               edge_checks);
      if (ctrl_episodes < 20 || ctrl_writes_waiting < 10 || first_rfms == 0)
        fail("too few PRAC_CTRL writes inside windows");
      if (ctrl_mode == "count" && ctrl_writes_next == 0) fail("no RFM count written in the cycle after an edge");
      if ((ctrl_mode == "lower" || ctrl_mode == "raise") && ctrl_seconds == 0)
        fail("no second Alert after a write");
      if (ctrl_mode != "raise" && max_acts < 2) fail("no window took two ACTs");
      if (act_check && edge_checks == 0) fail("no ACT gate checked");
    end else if (test_name == "reset") begin
      // reset in the middle of open obligations, then a clean run from the first cycle
      pcfg.thr_en = 1;
      pcfg.thr_interval = 20'd300;
      pcfg.thr_alerts = 8'd1;
      pcfg.thr_budget = 12'd4;
      for (int pass = 0; pass < 4; pass++) begin
        cut_short = 1;
        run($urandom_range(300, 2000), 1, 0, start);
        // the registered Alert bit is reset with us
        rst_n = 0;
        alert = 0;
        @(negedge clk);
        @(negedge clk);
        if (req.req.valid || gate != '0 || obligation != 0 || wake != 0 || alert_count != 0 ||
            throttled)
          fail("state left over in reset");
      end
      cut_short = 0;
      windows = 0;
      first_rfms = 0;
      run(cycles, 1, 2000, start);
      if (windows == 0 || first_rfms == 0) fail("no window after the resets");
      $display("windows after the resets %0d, throttled intervals %0d", windows, thr_intervals_on);
    end else if (test_name == "dram_reset") begin
      // DRAM resets among Alerts, windows and RAA counts, some with an Alert right after them
      pcfg.raa_en = 1;
      pcfg.raa_imt = 11'd4;
      pcfg.raa_mmt = 11'd6;
      pcfg.raa_rfm_dec = 11'd3;
      pcfg.raa_ref_dec = 11'd1;
      dram_reset_test = 1;
      resets = 0;
      reset_dropped = 0;
      reset_ignored = 0;
      after_windows = 0;
      run(cycles, 1, 2000, start);
      if (windows == 0 || first_rfms == 0) fail("no window was exercised");
      if (resets < 4 || reset_dropped == 0 || reset_ignored == 0 || after_windows == 0)
        fail($sformatf("%0d DRAM resets, %0d obligations dropped, %0d Alerts ignored, %0d windows right after",
                       resets, reset_dropped, reset_ignored, after_windows));
      if (raa_requests == 0) fail("no RAA request was exercised");
      $display("DRAM resets %0d, obligations dropped %0d, Alerts ignored %0d, windows right after %0d, windows %0d",
               resets, reset_dropped, reset_ignored, after_windows, windows);
    end else if (test_name == "xs") begin
      // One Alert per run at a set distance after an SRX of rank 0. Inside tXS the window of
      // rank 0 opens where tXS ends, and the ACT gate check holds the gates to that start.
      int xs_cycles;
      int offsets[$];
      int in_count;
      int after_count;
      xs_cycles = (int'(tim.t_xs) + 7) / 8;
      offsets = '{0, 1, 2, xs_cycles / 2, xs_cycles - 3, xs_cycles - 2, xs_cycles - 1,
                  xs_cycles + 2};
      in_count = 0;
      after_count = 0;
      act_check = 1;
      fake_refresh = 0;
      xs_test = 1;
      foreach (offsets[i]) begin
        int postponed_before;
        int windows_before;
        bit in_xs;
        postponed_before = postponed;
        windows_before = windows;
        xs_state = 0;
        xs_offset = offsets[i];
        xs_srx_at = NEVER;
        xs_srx_ck = NEVER;
        xs_alert_at = NEVER;
        run(xs_cycles + int'(tim.t_abo + 4 * tim.t_rfm) / 8 + 400, 0, 1500, start);
        if (xs_srx_ck == NEVER || windows == windows_before) begin
          fail($sformatf("offset %0d: no SRX or no window", offsets[i]));
        end else begin
          in_xs = 8 * xs_alert_at < xs_srx_ck + tim.t_xs;
          if (in_xs) in_count++;
          else after_count++;
          if (in_xs != (postponed > postponed_before))
            fail($sformatf("offset %0d: Alert at CK %0d, SRX at CK %0d, window %0s postponed",
                           offsets[i], 8 * xs_alert_at, xs_srx_ck, in_xs ? "not" : "wrongly"));
          $display("offset %0d: reference CK %0d, %0d CK after SRX, %0s tXS", offsets[i],
                   8 * xs_alert_at, 8 * xs_alert_at - xs_srx_ck, in_xs ? "inside" : "after");
        end
      end
      if (in_count < 4 || after_count == 0)
        fail($sformatf("%0d Alerts inside tXS and %0d after it", in_count, after_count));
      if (pcfg.act_limit != 0 && max_acts == 0) fail("no ACT was counted inside a window");
      if (edge_checks == 0) fail("no ACT gate checked");
      $display("tXS %0d CK, %0d Alerts inside, %0d after, %0d ACT gate checks, most ACTs %0d",
               tim.t_xs, in_count, after_count, edge_checks, max_acts);
    end else if (test_name == "asleep") begin
      // every rank in self-refresh: Alerts are counted and open nothing
      ranks = 1;
      cfg.two_ranks = 0;
      run(50, 0, 0, start);
      pwr_m[0] = PWR_SR;
      traffic_on = 0;
      for (int i = 0; i < 400; i++) begin
        @(negedge clk);
        pwr[0] = PWR_SR;
        drive_alert(1);
        issue = '0;
        if (obligation != 0 || req.req.valid || wake != 0) fail("Alert in self-refresh raised a request");
        reference_step();
      end
      @(posedge clk);
      #1;
      if (alert_count != 32'(rises) || rises == 0) fail("Alerts in self-refresh not counted");
    end else if (test_name == "ts") begin
      maint_rec_t first_run[$];
      longint first_start;
      int period, lead, every;
      period = 400;
      lead = 0;
      every = 3;
      begin
        longint cut;
        cut = max2(max2(tim.t_rc, tim.t_ras + tim.t_rp),
                   max2(tim.t_rtp + tim.t_rp, tim.cwl + 8 + tim.t_wr + tim.t_rp));
        lead = int'((cut + 8) / 8) + 3;
        period = lead + 4 * int'((tim.t_rfm + 7) / 8) + 8 + int'((tim.t_rfc + 7) / 8) + 40;
      end
      $display("cadence period %0d, lead %0d", period, lead);
      fake_refresh = 0;
      pcfg.prac_en = $test$plusargs("ts_alerts");
      pcfg.ts_period = 16'(period);
      pcfg.ts_lead = 12'(lead);
      pcfg.ts_ref_every = 4'(every);
      for (int pass = 0; pass < 2; pass++) begin
        void'($urandom(seed + 1000 * pass));
        pcfg.ts_en = 1;
        run(cycles, $test$plusargs("ts_alerts"), $test$plusargs("ts_alerts") ? 1500 : 0, start);
        pcfg.ts_en = 0;
        check_cadence(start - 1, period, every);
        if (pass == 0) begin
          first_run = maint_log;
          first_start = start;
        end else if (!$test$plusargs("ts_alerts")) begin
          if (first_run.size() != maint_log.size() || first_run.size() == 0)
            fail($sformatf("%0d and %0d cadence commands", first_run.size(), maint_log.size()));
          for (int i = 0; i < first_run.size() && i < maint_log.size(); i++) begin
            if (first_run[i].ck - 8 * first_start != maint_log[i].ck - 8 * start ||
                first_run[i].cmd != maint_log[i].cmd || first_run[i].rank != maint_log[i].rank)
              fail($sformatf("cadence command %0d differs between the two traffic streams: %s r%0d %0d / %s r%0d %0d", i,
                first_run[i].cmd.name(), first_run[i].rank, first_run[i].ck - 8 * first_start,
                maint_log[i].cmd.name(), maint_log[i].rank, maint_log[i].ck - 8 * start));
          end
          $display("cadence commands identical in both runs: %0d", maint_log.size());
        end
      end
    end else if (test_name == "ts_point") begin
      ts_point_test();
    end else if (test_name == "raa") begin
      pcfg.prac_en = 0;
      pcfg.raa_en = 1;
      begin
        int v;
        pcfg.raa_imt = $value$plusargs("imt=%d", v) ? 11'(v) : 11'd4;
        pcfg.raa_mmt = $value$plusargs("mmt=%d", v) ? 11'(v) : 11'd5;
      end
      pcfg.raa_rfm_dec = 11'd3;
      pcfg.raa_ref_dec = 11'd1;
      run(cycles, 0, 500, start);
      if (raa_pulses != raa_pulses_exp) fail($sformatf("%0d RAA RFM pulses, expected %0d", raa_pulses, raa_pulses_exp));
      if (raa_requests == 0 || raa_pulses == 0) fail("no RAA request was exercised");
      if (raa_blocked_cycles == 0) fail("no bank reached the maximum threshold");
      $display("RAA request cycles %0d, RFMs %0d, blocked bank cycles %0d", raa_requests,
               raa_pulses, raa_blocked_cycles);
    end else if (test_name == "throttle") begin
      pcfg.thr_en = 1;
      begin
        int v;
        pcfg.thr_interval = $value$plusargs("interval=%d", v) ? 20'(v) : 20'd300;
      end
      pcfg.thr_alerts = 8'd2;
      begin
        int v;
        pcfg.thr_budget = $value$plusargs("budget=%d", v) ? 12'(v) : 12'd5;
      end
      run(cycles, 1, 1500, start);
      if (thr_on_pulses != thr_on_exp) fail($sformatf("%0d throttle-on pulses, expected %0d", thr_on_pulses, thr_on_exp));
      if (thr_intervals_on == 0 || thr_blocked == 0) fail("throttling was not exercised");
      $display("throttled intervals %0d, blocked port cycles %0d", thr_intervals_on, thr_blocked);
      if (scrub_pct != 0) begin
        $display("scrub ACTs while throttled %0d, with port 0 blocked %0d", scrub_acts_throttled,
                 scrub_acts_blocked);
        if (scrub_acts_blocked == 0) fail("no scrub ACT met a blocked port 0");
      end
    end else if (test_name == "throttle_edge") begin
      // Alert-rate throttling alone, with short intervals that alternate between throttled and
      // not, and ACTs in nearly every cycle, so that ACTs meet every interval boundary
      pcfg.prac_en = 0;
      pcfg.thr_en = 1;
      begin
        int v;
        pcfg.thr_interval = $value$plusargs("interval=%d", v) ? 20'(v) : 20'd40;
        pcfg.thr_budget = $value$plusargs("budget=%d", v) ? 12'(v) : 12'd0;
      end
      begin
        int v;
        pcfg.thr_alerts = $value$plusargs("thr_alerts=%d", v) ? 8'(v) : 8'd2;
      end
      run(cycles, 1, 200, start);
      if (thr_on_pulses != thr_on_exp) fail($sformatf("%0d throttle-on pulses, expected %0d", thr_on_pulses, thr_on_exp));
      $display("throttled intervals %0d, started %0d, ACTs just before one %0d, in its first cycle %0d",
               thr_intervals_on, thr_on_exp, thr_acts_before, thr_acts_first);
      if (thr_on_exp < 10 || thr_acts_before == 0 || (pcfg.thr_budget != 0 && thr_acts_first == 0))
        fail("interval boundaries not exercised");
    end else begin
      fail({"unknown test ", test_name});
    end

    $display("cycles run %0d", cycle);
    if (errors == 0) $display("TEST PASSED");
    else $display("TEST FAILED (%0d errors)", errors);
    $finish;
  end

  // Every cadence command must be on the pins at CK 8 * (E + k * period + 2 + j * G + r), with
  // G the slot length, E the first cycle with ts_en set and j the slot (RFMab 0 to N-1, REFab
  // N). The issue slots seen here reach the pins one cycle later.
  task automatic check_cadence(longint e, int period, int every);
    int n = pcfg.rfm_count inside {3'd1, 3'd2} ? int'(pcfg.rfm_count) : 4;
    int g = int'((tim.t_rfm + 7) / 8);
    maint_rec_t exp[$];
    int k = 1;
    if (g < 3) g = 3;
    while (e + k * period + 1 < cycle) begin
      for (int j = 0; j <= n; j++) begin
        for (int r = 0; r < ranks; r++) begin
          if (j < n) exp.push_back('{8 * (e + k * period + 1 + j * g + r), CMD_RFMAB, r});
          else if (k % every == 0) exp.push_back('{8 * (e + k * period + 1 + j * g + r), CMD_REFAB, r});
        end
      end
      k++;
    end
    // compare what must have landed before the end of the run
    while (exp.size() > 0 && exp[$].ck >= 8 * (cycle - 4)) void'(exp.pop_back());
    while (maint_log.size() > 0 && maint_log[$].ck >= 8 * (cycle - 4)) void'(maint_log.pop_back());
    if ($test$plusargs("ts_alerts")) begin
      // Alert obligations may move cadence commands, so only count them
      if (maint_log.size() < exp.size()) fail("cadence commands missing under Alerts");
      return;
    end
    $display("cadence check: %0d commands, %0d expected, first at %0d", maint_log.size(), exp.size(),
             maint_log.size() > 0 ? maint_log[0].ck - 8 * e : -1);
    if (exp.size() != maint_log.size())
      fail($sformatf("%0d cadence commands, expected %0d", maint_log.size(), exp.size()));
    for (int i = 0; i < exp.size() && i < maint_log.size(); i++) begin
      if (exp[i].ck != maint_log[i].ck || exp[i].cmd != maint_log[i].cmd || exp[i].rank != maint_log[i].rank) begin
        fail($sformatf("cadence command %0d: %s rank %0d at CK %0d, expected %s rank %0d at %0d", i,
                       maint_log[i].cmd.name(), maint_log[i].rank, maint_log[i].ck - 8 * e,
                       exp[i].cmd.name(), exp[i].rank, exp[i].ck - 8 * e));
        break;
      end
    end
  endtask

  // ---------------------------------------------------------------------------------------
  // Timing-safe points checked one by one: an Alert obligation served at a point, a PRAC_CTRL
  // write inside a sequence (+ts_write=off or count) and a lead that reaches past the previous
  // point (+ts_lead_over). Each point k at pin cycle P = E + k * period + 2 must give one REFab
  // per rank, no earlier than its slot, a point without an Alert must be exact, no ACT, RD or
  // WR may be on the pins from P - lead through W = max(P + N*G + 2, L + 1), with L the pin
  // cycle of the point's last REFab, and o_ts_window must be high from P - lead - TS_SEQ_AHEAD - 2 through
  // W - 1 and low between windows. Slot cycle s reaches the pins in s + 1, and the manager
  // sees those commands in s + 1 as well.
  bit     ts_probe;
  bit     ts_script;
  longint ts_e = -1;
  int     ts_period;
  int     ts_lead;
  longint ts_alert_at[$];
  bit     ts_alert_point[int];
  string  ts_write;
  longint ts_write_at = -1;
  int     ts_n_old;
  int     ts_n_new;
  bit     ts_flag[longint];
  bit     ts_srx[longint];
  bit     ts_traffic[longint];
  bit     ts_gate_open[longint];

  always @(negedge clk) begin
    #2;
    if (ts_probe && rst_n) begin
      ts_flag[cycle] = ts_window;
      ts_srx[cycle]  = srx_allowed;
      ts_gate_open[cycle] = gate.act_block == '0 && gate.rd_block == '0 && gate.wr_block == '0 &&
        gate.pre_block == '0;
      for (int s = 0; s < NUM_SLOTS; s++) begin
        if (issue[s].cmd.valid && issue[s].cmd.cmd inside {CMD_ACT, CMD_RD, CMD_RDA, CMD_WR, CMD_WRA})
          ts_traffic[cycle] = 1;
      end
    end
  end

  function automatic int ts_slot_len();
    int g = int'((tim.t_rfm + 7) / 8);
    return g < 3 ? 3 : g;
  endfunction

  function automatic longint ts_point_at(int k);
    return ts_e + longint'(k) * ts_period + 2;
  endfunction

  // the count a point runs with: settings are taken three cycles before its pin cycle
  function automatic int ts_count_of(int k);
    return ts_write_at >= 0 && ts_point_at(k) - 3 >= ts_write_at ? ts_n_new : ts_n_old;
  endfunction

  // Alerts and the register write, relative to the first cycle of the run
  task automatic ts_script_step();
    if (ts_e < 0) begin
      longint g = ts_slot_len();
      int offsets[$] = '{2, 23, 9, 5, 14, -3, -(int'(g) + 4)};
      ts_e = cycle - 1;
      if ($test$plusargs("ts_alert_points")) begin
        for (int k = 2; ts_point_at(k) < ts_e + cycles - 600; k += 2) begin
          ts_alert_at.push_back(ts_point_at(k) - offsets[(k / 2) % offsets.size()]);
          ts_alert_point[k] = 1;
        end
      end
      if (ts_write != "") ts_write_at = ts_point_at(2) + 2 * g + 5;
    end
    alert = 0;
    foreach (ts_alert_at[i]) if (cycle >= ts_alert_at[i] && cycle < ts_alert_at[i] + 2) alert = 1;
    if (cycle == ts_write_at) begin
      // PRAC_CTRL 0x100 clears ts_en and sets rfm_count 1, the other write keeps ts_en
      if (ts_write == "off") pcfg.ts_en = 0;
      pcfg.rfm_count = 3'(ts_n_new);
    end
  endtask

  task automatic ts_point_test();
    longint start;
    int g = ts_slot_len();
    int rfc = int'((tim.t_rfc + 7) / 8);
    longint cut = max2(max2(tim.t_rc, tim.t_ras + tim.t_rp),
                       max2(tim.t_rtp + tim.t_rp, tim.cwl + 8 + tim.t_wr + tim.t_rp));
    int every = 1;
    bit lead_over = $test$plusargs("ts_lead_over");
    bit alerts = $test$plusargs("ts_alert_points");
    ts_n_old = pcfg.rfm_count inside {3'd1, 3'd2} ? int'(pcfg.rfm_count) : 4;
    ts_n_new = 1;
    if (!$value$plusargs("ts_write=%s", ts_write)) ts_write = "";
    ts_lead = int'((cut + 8) / 8) + 3;
    // the period rule plus room for an obligation to move a point by N + 2 slots
    ts_period = ts_lead + (ts_n_old + 1) * g + 3 + rfc + 40 + (alerts ? (ts_n_old + 2) * g : 0);
    if (lead_over) begin
      ts_period = 40;
      ts_lead = 36;
      every = 15;
    end
    $display("cadence period %0d, lead %0d, G %0d", ts_period, ts_lead, g);
    fake_refresh = 0;
    pcfg.prac_en = alerts;
    pcfg.ts_period = 16'(ts_period);
    pcfg.ts_lead = 12'(ts_lead);
    pcfg.ts_ref_every = 4'(every);
    pcfg.ts_en = 1;
    ts_script = 1;
    ts_probe = 1;
    run(cycles, 0, 1500, start);
    ts_probe = 0;
    if (ts_e != start - 1) fail($sformatf("entry cycle %0d, run started in %0d", ts_e, start));
    ts_point_check(lead_over);
  endtask

  task automatic ts_point_check(bit lead_over);
    int g = ts_slot_len();
    longint last = cycle - 4;
    int clean = 0;
    int moved = 0;
    int checked = 0;
    bit off_seen = 0;
    if (lead_over) begin
      int low = 0;
      for (longint c = ts_e + 2; c < last; c++) if (!ts_flag[c]) low++;
      if (low != 0) fail($sformatf("o_ts_window low in %0d cycles with the windows overlapping", low));
      if (maint_log.size() == 0) fail("no cadence command");
      $display("o_ts_window checked over %0d cycles, %0d cadence commands", last - ts_e - 2,
               maint_log.size());
      return;
    end
    for (longint c = ts_e + 1; c <= ts_point_at(1) - ts_lead - TS_SEQ_AHEAD - 3; c++)
      if (ts_flag[c]) fail($sformatf("o_ts_window high in cycle %0d before the first window", c - ts_e));
    for (int k = 1; ; k++) begin
      longint p = ts_point_at(k);
      longint next_lead = p + ts_period - ts_lead;
      int n = ts_count_of(k);
      bit alerted = ts_alert_point.exists(k);
      bit off_here = ts_write == "off" && p + longint'(n + 1) * g + 8 > ts_write_at;
      longint refab[MAX_RANKS];
      int refabs[MAX_RANKS];
      maint_rec_t cmds[$];
      maint_rec_t exp[$];
      longint l = -1;
      longint w;
      if (next_lead + 10 > last) break;
      foreach (refab[r]) begin
        refab[r] = -1;
        refabs[r] = 0;
      end
      foreach (maint_log[i]) begin
        longint pin = maint_log[i].ck / 8 + 1;
        if (pin >= p - ts_lead && pin < next_lead) begin
          cmds.push_back(maint_log[i]);
          if (maint_log[i].cmd == CMD_REFAB) begin
            refabs[maint_log[i].rank]++;
            refab[maint_log[i].rank] = max2(refab[maint_log[i].rank], pin);
          end
        end
      end
      for (int j = 0; j <= n; j++) begin
        for (int r = 0; r < ranks; r++) begin
          exp.push_back('{8 * (p - 1 + j * g + r), j < n ? CMD_RFMAB : CMD_REFAB, r});
        end
      end

      if (off_here) begin
        // ts_en seen clear in cycle D: what was on the slots up to D is the schedule, then nothing
        while (exp.size() > 0 && exp[$].ck / 8 > ts_write_at) void'(exp.pop_back());
        if (cmds.size() != exp.size())
          fail($sformatf("point %0d: %0d cadence commands up to the write, expected %0d", k, cmds.size(), exp.size()));
        for (int i = 0; i < cmds.size() && i < exp.size(); i++)
          if (cmds[i] != exp[i]) fail($sformatf("point %0d: command %0d at CK %0d, expected %0d", k, i, cmds[i].ck, exp[i].ck));
        foreach (maint_log[i])
          if (maint_log[i].ck / 8 > ts_write_at)
            fail($sformatf("%s to rank %0d in slot cycle %0d after ts_en cleared in %0d", maint_log[i].cmd.name(),
                           maint_log[i].rank, maint_log[i].ck / 8 - ts_e, ts_write_at - ts_e));
        for (longint c = ts_write_at; c < last; c++) begin
          if (!ts_gate_open[c]) begin
            fail($sformatf("window still closed in cycle %0d, ts_en cleared in %0d", c - ts_e, ts_write_at - ts_e));
            break;
          end
        end
        for (longint c = ts_write_at + 1; c < last; c++) begin
          if (ts_flag[c]) begin
            fail($sformatf("o_ts_window high in cycle %0d, ts_en cleared in %0d", c - ts_e, ts_write_at - ts_e));
            break;
          end
        end
        if (!ts_flag[ts_write_at]) fail("o_ts_window low in the cycle ts_en was cleared");
        for (longint c = ts_write_at + 1; c < last; c++) begin
          if (!ts_srx[c]) begin
            fail($sformatf("o_srx_allowed low in cycle %0d, ts_en cleared in %0d", c - ts_e,
                           ts_write_at - ts_e));
            break;
          end
        end
        off_seen = 1;
        checked++;
        break;
      end

      for (int r = 0; r < ranks; r++) begin
        if (refabs[r] != 1) fail($sformatf("point %0d: %0d REFab to rank %0d", k, refabs[r], r));
        if (refab[r] >= 0 && refab[r] < p + n * g + r)
          fail($sformatf("point %0d: REFab to rank %0d in cycle %0d, before its slot", k, r, refab[r] - p));
        l = max2(l, refab[r]);
      end
      w = max2(p + n * g + 2, l + 1);
      if (!alerted) begin
        if (cmds.size() != exp.size())
          fail($sformatf("point %0d: %0d commands, expected %0d", k, cmds.size(), exp.size()));
        for (int i = 0; i < cmds.size() && i < exp.size(); i++) begin
          if (cmds[i] != exp[i]) begin
            fail($sformatf("point %0d: %s rank %0d at CK %0d, expected %s rank %0d at %0d", k,
                           cmds[i].cmd.name(), cmds[i].rank, cmds[i].ck - 8 * ts_e, exp[i].cmd.name(),
                           exp[i].rank, exp[i].ck - 8 * ts_e));
            break;
          end
        end
        if (!ts_gate_open[w]) fail($sformatf("point %0d: window still closed in cycle %0d", k, w - p));
        clean++;
      end else if (w > p + n * g + 2) begin
        moved++;
      end
      for (longint c = p - ts_lead - 1; c <= w - 1; c++) begin
        if (ts_traffic.exists(c)) begin
          fail($sformatf("point %0d: ACT, RD or WR on the pins in cycle %0d, window to %0d", k, c + 1 - p, w - p));
          break;
        end
      end
      if (ts_gate_open[w - 1]) fail($sformatf("point %0d: window open in its last cycle %0d", k, w - p));
      for (longint c = p - ts_lead - TS_SEQ_AHEAD - 2; c <= w - 1; c++) begin
        if (!ts_flag[c]) begin
          fail($sformatf("point %0d: o_ts_window low in cycle %0d, window %0d to %0d", k, c - p,
                         -ts_lead, w - p));
          break;
        end
      end
      // An SRX decided in P - 6 or P - 5 is on the pins in P - 2 or P - 1, after the point has
      // found its rank in self-refresh, and no other SRX may be decided in timing-safe mode.
      for (longint c = p - ts_lead - TS_SEQ_AHEAD - 2; c <= next_lead - TS_SEQ_AHEAD - 3; c++) begin
        if (ts_srx.exists(c) && ts_srx[c] != (c == p - 6 || c == p - 5)) begin
          fail($sformatf("point %0d: o_srx_allowed is %b in cycle %0d", k, ts_srx[c], c - p));
          break;
        end
      end
      for (longint c = w; c <= next_lead - TS_SEQ_AHEAD - 3; c++) begin
        if (ts_flag[c]) begin
          fail($sformatf("point %0d: o_ts_window high in cycle %0d, window ended in %0d", k, c - p, w - p));
          break;
        end
      end
      checked++;
    end
    $display("points checked %0d, exact %0d, moved by an obligation %0d", checked, clean, moved);
    if (ts_write == "off") begin
      if (!off_seen) fail("the point of the register write was not reached");
    end else if (checked < 4 || clean < 2) begin
      fail("too few points checked");
    end
    if ($test$plusargs("ts_alert_points") && moved == 0) fail("no point moved by an obligation");
    if (ts_write == "count" && ts_count_of(checked) == ts_n_old) fail("no point after the register write");
  endtask

endmodule
