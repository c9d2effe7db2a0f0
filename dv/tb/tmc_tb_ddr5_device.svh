// DDR5 rank model with its timing checker
class tmc_tb_ddr5_device;
  // one possible refresh history of the design: ticks so far, REFs counted, and whether the
  // latest REF went beyond the pull-in limit
  typedef struct {
    longint ticks;
    longint counted;
    bit     beyond;
  } refresh_history_t;

  typedef enum int {
    POWER_ACTIVE,
    POWER_DOWN,
    POWER_SELF_REFRESH
  } power_e;

  localparam int BANKS = 32;
  // the controller's own share of the alert quiet time (Interface, Alert quiet time)
  localparam int ALERT_CTRL_CK = 16;
  localparam int GROUPS = 8;

  int                 sc;
  int                 rank;
  tmc_tb_config       cfg;
  tmc_tb_burst        storage      [dram_key_t];
  string              violations   [         $];

  // banks, indexed {bg, ba}
  bit                 open         [     BANKS];
  int                 open_row     [     BANKS];
  bit                 column_seen  [     BANKS];
  longint             bank_act     [     BANKS];
  longint             bank_pre     [     BANKS];
  longint             bank_rd      [     BANKS];
  longint             bank_wr      [     BANKS];
  longint             refsb_end    [         4];

  // bank groups
  longint             group_act    [    GROUPS];
  longint             group_rd     [    GROUPS];
  longint             group_wr     [    GROUPS];

  // rank
  longint             act_history  [         $];
  longint             last_act;
  longint             last_rd;
  longint             last_wr;
  longint             busy_until;
  string              busy_name;
  longint             busy_start;
  longint             last_refsb;
  longint             last_mrw;
  longint             last_mrr;
  longint             last_mpc;
  longint             last_pde;
  longint             last_pdx;
  longint             last_srx;
  longint             quiet_load;
  bit                 quiet_from_auto;
  longint             refreshes_after_auto;
  power_e             power;
  bit           [7:0] mode_register[       256];

  // PRAC and RAA
  int unsigned        row_count    [     BANKS][int];
  int                 rows_over;
  bit                 alert;
  int                 raa          [     BANKS];
  int                 raa_worst;
  longint             activates;
  longint             refreshes;
  longint             rfms;

  // refresh debt, counted in REFab units against the tREFI ticks
  bit                 refresh_on;
  real                next_tick;
  real                tick_queue   [         $];
  longint             ticks;
  longint             ticks_early;
  longint             ticks_late;
  longint             refreshed;
  bit                 round_done   [         4];
  bit                 hot;
  int                 worst_debt;
  int                 lowest_debt;
  string              pullin_excess;
  refresh_history_t   histories    [         $];

  function new(int sc, int rank, tmc_tb_config cfg);
    this.sc   = sc;
    this.rank = rank;
    this.cfg  = cfg;
    reset_state();
  endfunction

  // bank state and timing history restart with the controller; storage is kept
  function void reset_state();
    for (int b = 0; b < BANKS; b++) begin
      open[b]        = 0;
      open_row[b]    = 0;
      column_seen[b] = 0;
      bank_act[b]    = LONG_AGO;
      bank_pre[b]    = LONG_AGO;
      bank_rd[b]     = LONG_AGO;
      bank_wr[b]     = LONG_AGO;
    end
    for (int g = 0; g < GROUPS; g++) begin
      group_act[g] = LONG_AGO;
      group_rd[g]  = LONG_AGO;
      group_wr[g]  = LONG_AGO;
    end
    foreach (refsb_end[i]) refsb_end[i] = LONG_AGO;
    act_history.delete();
    last_act   = LONG_AGO;
    last_rd    = LONG_AGO;
    last_wr    = LONG_AGO;
    busy_until = LONG_AGO;
    busy_start = LONG_AGO;
    busy_name  = "";
    last_refsb = LONG_AGO;
    last_mrw   = LONG_AGO;
    last_mrr   = LONG_AGO;
    last_mpc   = LONG_AGO;
    last_pde   = LONG_AGO;
    last_pdx   = LONG_AGO;
    last_srx   = LONG_AGO;
    quiet_load = LONG_AGO;
    quiet_from_auto = 0;
    power      = POWER_ACTIVE;
    foreach (raa[b]) raa[b] = 0;
    raa_worst  = 0;
    refresh_on = 0;
    hot        = 0;
    restart_debt(0);
  endfunction

  function void need(longint t, longint earliest, string name);
    if (t < earliest)
      violations.push_back(
        $sformatf("%s: CK %0d is %0d CK early (earliest %0d)", name, t, earliest - t, earliest));
  endfunction

  function void rule(bit ok, string name);
    if (!ok) violations.push_back(name);
  endfunction

  function int bank_of(tmc_phy_cmd_t cmd);
    return int'(cmd.bg) * 4 + int'(cmd.ba);
  endfunction

  function dram_key_t key_of(tmc_phy_cmd_t cmd);
    tmc_daddr_t addr;
    addr.rank = cmd.rank;
    addr.bg   = cmd.bg;
    addr.ba   = cmd.ba;
    addr.row  = ROW_W'(open_row[bank_of(cmd)]);
    addr.col  = cmd.col[10:4];
    return tmc_tb_config::key_of(addr);
  endfunction

  // precharge of one bank at CK t, explicit or automatic
  function void precharge(int b, longint t, string name);
    need(t, bank_act[b] + cfg.tim.t_ras, {name, " tRAS"});
    need(t, bank_rd[b] + cfg.tim.t_rtp, {name, " tRTP"});
    need(t, bank_wr[b] + cfg.tim.cwl + 8 + cfg.tim.t_wr, {name, " tWR"});
    open[b]     = 0;
    bank_pre[b] = t;
    if (t > quiet_load) begin
      quiet_load      = t;
      quiet_from_auto = name != "PREpb" && name != "PREab";
    end
  endfunction

  function longint quiet_end();
    return quiet_load + cfg.tim.t_alert_quiet + ALERT_CTRL_CK;
  endfunction

  // a REF right behind the quiet time of an RDA or WRA precharge
  function void note_refresh_quiet(longint t);
    if (quiet_from_auto && t < quiet_end() + 64) refreshes_after_auto++;
  endfunction

  function bit in_refsb(longint t);
    foreach (refsb_end[i]) if (t < refsb_end[i] && t >= refsb_end[i] - cfg.tim.t_rfcsb) return 1;
    return 0;
  endfunction

  function void all_closed(longint t, string name);
    for (int b = 0; b < BANKS; b++) begin
      rule(!open[b], $sformatf("%s with bank %0d open", name, b));
      need(t, bank_pre[b] + cfg.tim.t_rp, $sformatf("%s tRP of bank %0d", name, b));
    end
  endfunction

  // Check one command at CK t and apply it. Returns the burst for RD, RDA, WR and WRA.
  function tmc_tb_burst command(tmc_phy_cmd_t cmd, longint t, output bit row_hit);
    int          b = bank_of(cmd);
    int          g = int'(cmd.bg);
    tmc_tb_burst burst = null;
    tmc_cmd_e    kind = cmd.cmd;
    string       name = kind.name();
    row_hit = 0;

    // A REF right before SRE belongs to the self-refresh entry, not to the debt.
    if (pullin_excess != "" && kind != CMD_SRE) violations.push_back(pullin_excess);
    pullin_excess = "";
    settle_histories(kind == CMD_SRE);

    // power state and rank-wide busy times
    if (power == POWER_SELF_REFRESH) rule(kind == CMD_SRX, {name, " in self-refresh"});
    if (power == POWER_DOWN) rule(kind == CMD_PDX, {name, " in power-down"});
    if (kind == CMD_SRX) rule(power == POWER_SELF_REFRESH, "SRX outside self-refresh");
    if (kind == CMD_PDX) rule(power == POWER_DOWN, "PDX outside power-down");
    need(t, busy_until, {name, " inside ", busy_name});
    need(t, last_pdx + cfg.tim.t_xp, {name, " tXP"});
    need(t, last_srx + cfg.tim.t_xs, {name, " tXS"});
    need(t, last_mrw + cfg.tim.t_mrw, {name, " tMRW"});
    need(t, last_mrr + cfg.tim.t_mrr, {name, " tMRR"});
    if (kind == CMD_PDX) need(t, last_pde + cfg.tim.t_cpded, "PDX tCPDED");
    if (kind inside {CMD_RD, CMD_RDA, CMD_WR, CMD_WRA})
      rule(cmd.col[3:0] == 0 && (!cfg.dev_x8 || !cmd.col[10]), $sformatf(
           "%s column %0h", name, cmd.col));
    if (cfg.banks == 16 && !(kind inside {CMD_PREAB, CMD_REFAB, CMD_RFMAB, CMD_MRW, CMD_MRR, CMD_MPC,
                                          CMD_PDE, CMD_PDX, CMD_SRE, CMD_SRX}))
      rule(cmd.ba[1] == 0, $sformatf("%s to bank %0d of a 16-bank device", name, cmd.ba));

    case (kind)
      CMD_ACT: begin
        rule(!open[b], $sformatf("ACT to open bank %0d", b));
        need(t, bank_pre[b] + cfg.tim.t_rp, "ACT tRP");
        need(t, bank_act[b] + cfg.tim.t_rc, "ACT tRC");
        need(t, group_act[g] + cfg.tim.t_rrd_l, "ACT tRRD_L");
        need(t, last_act + cfg.tim.t_rrd_s, "ACT tRRD_S");
        if (act_history.size() >= 4) need(t, act_history[0] + cfg.tim.t_faw, "ACT tFAW");
        need(t, refsb_end[cmd.ba], "ACT tRFCsb");
        need(t, last_refsb + cfg.tim.t_refsbrd, "ACT tREFSBRD");
        open[b]        = 1;
        open_row[b]    = int'(cmd.row);
        column_seen[b] = 0;
        bank_act[b]    = t;
        group_act[g]   = t;
        last_act       = t;
        quiet_load     = t;
        quiet_from_auto = 0;
        act_history.push_back(t);
        if (act_history.size() > 4) void'(act_history.pop_front());
        activates++;
        count_row(b, int'(cmd.row));
        if (rows_over > 0) alert = 1;
        if (cfg.prac_cfg.raa_en) begin
          raa[b]++;
          if (raa[b] > raa_worst) raa_worst = raa[b];
          rule(raa[b] <= int'(cfg.prac_cfg.raa_mmt), $sformatf(
               "ACT RAA count of bank %0d is %0d, above the maximum threshold %0d",
               b,
               raa[b],
               cfg.prac_cfg.raa_mmt
               ));
        end
      end
      CMD_RD, CMD_RDA: begin
        rule(open[b], $sformatf("%s to closed bank %0d", name, b));
        need(t, bank_act[b] + cfg.tim.t_rcd, {name, " tRCD"});
        need(t, group_rd[g] + cfg.tim.t_ccd_l, {name, " tCCD_L"});
        need(t, last_rd + cfg.tim.t_ccd_s, {name, " tCCD_S"});
        need(t, group_wr[g] + cfg.tim.cwl + 8 + cfg.tim.t_wtr_l, {name, " tWTR_L"});
        need(t, last_wr + cfg.tim.cwl + 8 + cfg.tim.t_wtr_s, {name, " tWTR_S"});
        row_hit        = column_seen[b];
        column_seen[b] = 1;
        bank_rd[b]     = t;
        group_rd[g]    = t;
        last_rd        = t;
        burst          = read_burst(key_of(cmd));
        if (kind == CMD_RDA) precharge(b, t + cfg.tim.t_rtp, "RDA auto-precharge");
      end
      CMD_WR, CMD_WRA: begin
        rule(open[b], $sformatf("%s to closed bank %0d", name, b));
        need(t, bank_act[b] + cfg.tim.t_rcd, {name, " tRCD"});
        need(t, group_wr[g] + cfg.tim.t_ccd_l_wr, {name, " tCCD_L_WR"});
        need(t, last_wr + cfg.tim.t_ccd_s, {name, " tCCD_S"});
        row_hit              = column_seen[b];
        column_seen[b]       = 1;
        bank_wr[b]           = t;
        group_wr[g]          = t;
        last_wr              = t;

        // The PHY model fills the burst when its last UI arrives, so reads see command order.
        burst                = new('0, 0);
        burst.t_command      = t;
        storage[key_of(cmd)] = burst;
        if (kind == CMD_WRA) precharge(b, t + cfg.tim.cwl + 8 + cfg.tim.t_wr, "WRA auto-precharge");
      end
      CMD_PREPB: begin
        if (open[b]) precharge(b, t, "PREpb");
        else if (t > quiet_load) quiet_load = t;
      end
      CMD_PREAB: begin
        for (int i = 0; i < BANKS; i++) if (open[i]) precharge(i, t, "PREab");
        if (t > quiet_load) quiet_load = t;
      end
      CMD_REFAB, CMD_RFMAB: begin
        all_closed(t, name);
        if (kind == CMD_REFAB) note_refresh_quiet(t);
        if (kind == CMD_REFAB) need(t, quiet_end(), "REFAB alert quiet time");
        busy_start = t;
        busy_until = t + (kind == CMD_REFAB ? cfg.tim.t_rfc : cfg.tim.t_rfm);
        busy_name  = kind == CMD_REFAB ? "tRFC" : "tRFM";
        if (kind == CMD_RFMAB) begin
          mitigate();
          rfms++;
          raa_lower(-1, int'(cfg.prac_cfg.raa_rfm_dec));
        end else begin
          refreshes++;
          refresh_counted(t);
          raa_lower(-1, int'(cfg.prac_cfg.raa_ref_dec));
        end
      end
      CMD_REFSB: begin
        for (int group = 0; group < GROUPS; group++) begin
          int i = group * 4 + int'(cmd.ba);
          rule(!open[i], $sformatf("REFsb with bank %0d open", i));
          need(t, bank_pre[i] + cfg.tim.t_rp, "REFsb tRP");
        end
        need(t, refsb_end[cmd.ba], "REFsb tRFCsb");
        need(t, quiet_end(), "REFsb alert quiet time");
        note_refresh_quiet(t);
        refsb_end[cmd.ba] = t + cfg.tim.t_rfcsb;
        last_refsb        = t;
        refreshes++;
        raa_lower(int'(cmd.ba), int'(cfg.prac_cfg.raa_ref_dec));
        rule(!round_done[cmd.ba], $sformatf("REFsb of bank %0d twice in one round", cmd.ba));
        round_done[cmd.ba] = 1;
        if (round_complete()) begin
          foreach (round_done[i]) round_done[i] = 0;
          refresh_counted(t);
        end
      end
      CMD_MRW: begin
        need(t, last_mrw + cfg.tim.t_mrd, "MRW tMRD");
        need(t, last_mpc + cfg.tim.t_mrd, "MRW tMRD after MPC");
        mode_register[cmd.mra] = cmd.mrd;
        last_mrw               = t;
      end
      CMD_MRR: begin
        need(t, last_mrw + cfg.tim.t_mrd, "MRR tMRD");
        need(t, last_mpc + cfg.tim.t_mrd, "MRR tMRD after MPC");
        burst              = new('0, 1);
        burst.data[0][7:0] = mode_register[cmd.mra];
        last_mrr           = t;
      end
      CMD_MPC: begin
        need(t, last_mrw + cfg.tim.t_mrd, "MPC tMRD");
        need(t, last_mpc + cfg.tim.t_mrd, "MPC tMRD after MPC");
        last_mpc = t;
      end
      CMD_PDE: begin
        need(t, quiet_end(), "PDE alert quiet time");
        need(t, last_rd + cfg.tim.t_rdpden, "PDE tRDPDEN");
        need(t, last_mrr + cfg.tim.t_rdpden, "PDE tRDPDEN after MRR");
        need(t, last_wr + cfg.tim.t_wrpden, "PDE tWRPDEN");
        power    = POWER_DOWN;
        last_pde = t;
      end
      CMD_PDX: begin
        power    = POWER_ACTIVE;
        last_pdx = t;
      end
      CMD_SRE: begin
        all_closed(t, "SRE");
        need(t, quiet_end(), "SRE alert quiet time");
        need(t, last_rd + cfg.tim.t_rdpden, "SRE tRDPDEN");
        need(t, last_mrr + cfg.tim.t_rdpden, "SRE tRDPDEN after MRR");
        need(t, last_wr + cfg.tim.t_wrpden, "SRE tWRPDEN");
        power    = POWER_SELF_REFRESH;
        last_pde = t;
      end
      CMD_SRX: begin
        need(t, last_pde + cfg.tim.t_cpded, "SRX tCPDED");
        power    = POWER_ACTIVE;
        last_srx = t;
        resume_refresh(t);
      end
      default: rule(0, $sformatf("command code %0d", kind));
    endcase
    return burst;
  endfunction

  function tmc_tb_burst read_burst(dram_key_t key);
    if (!storage.exists(key)) storage[key] = new('0, 1);
    return storage[key];
  endfunction

  function void count_row(int b, int row);
    if (!row_count[b].exists(row)) row_count[b][row] = 0;
    row_count[b][row]++;
    if (cfg.alert_threshold > 0 && row_count[b][row] == cfg.alert_threshold) rows_over++;
  endfunction

  // Every RFMab resets the highest counter of each bank and releases Alert. A row still at
  // the threshold raises Alert again at the rank's next ACT, so each episode is a new edge.
  function void mitigate();
    alert = 0;
    for (int b = 0; b < BANKS; b++) begin
      int          top_row = -1;
      int unsigned top = 0;
      foreach (row_count[b][row])
      if (row_count[b][row] > top) begin
        top     = row_count[b][row];
        top_row = row;
      end
      if (top_row < 0) continue;
      if (cfg.alert_threshold > 0 && top >= cfg.alert_threshold) rows_over--;
      row_count[b][top_row] = 0;
    end
  endfunction

  // rolling activation counts, bank -1 for every bank
  function void raa_lower(int bank_index, int amount);
    for (int b = 0; b < BANKS; b++) begin
      if (bank_index >= 0 && b % 4 != bank_index) continue;
      raa[b] = raa[b] > amount ? raa[b] - amount : 0;
    end
  endfunction

  function bit round_complete();
    for (int i = 0; i < (cfg.banks == 32 ? 4 : 2); i++) if (!round_done[i]) return 0;
    return 1;
  endfunction

  // refresh debt
  function void restart_debt(longint t);
    tick_queue.delete();
    next_tick   = real'(t) + refresh_period();
    ticks       = 0;
    ticks_early = 0;
    ticks_late  = 0;
    refreshed   = 0;
    worst_debt  = 0;
    lowest_debt = 0;
    pullin_excess = "";
    histories.delete();
    begin
      refresh_history_t start = '{ticks: 0, counted: 0, beyond: 0};
      histories.push_back(start);
    end
    foreach (round_done[i]) round_done[i] = 0;
  endfunction

  function real refresh_period();
    return hot ? cfg.tim.t_refi / 2.0 : real'(cfg.tim.t_refi);
  endfunction

  // Self-refresh keeps the debt and holds the tick, so the next tick is a whole period after
  // SRX. Ticks counted early before SRE may never have happened in the design.
  function void resume_refresh(longint t);
    tick_queue.delete();
    next_tick = real'(t) + refresh_period();
  endfunction

  // The design's first tick may come anywhere in the first period, so the early count
  // starts with one tick.
  function void start_refresh(longint t);
    restart_debt(t);
    ticks_early = 1;
    refresh_on  = 1;
  endfunction

  // The design's tick may differ from ours by the slack, and by up to one period when the
  // temperature flag changes, so the limits are checked against late and early tick counts.
  function void advance_refresh(longint now, bit temp_high);
    int slack = cfg.refresh_slack;
    if (!refresh_on || power == POWER_SELF_REFRESH) return;
    if (temp_high != hot) begin
      real remaining = next_tick - now;
      hot = temp_high;
      ticks_early++;
      tick_queue.push_back(now + (remaining > refresh_period() ? remaining : refresh_period()));
      next_tick = now + 2 * refresh_period();
    end
    while (next_tick - slack <= now) begin
      ticks_early++;
      tick_queue.push_back(next_tick);
      next_tick += refresh_period();
    end
    while (tick_queue.size() > 0 && tick_queue[0] + slack <= now) begin
      void'(tick_queue.pop_front());
      ticks_late++;
      if (ticks_late - refreshed > postpone_limit())
        violations.push_back($sformatf(
                             "refresh debt %0d above the postponement limit %0d at CK %0d",
                             ticks_late - refreshed,
                             postpone_limit(),
                             now
                             ));
    end
    ticks = ticks_late;
    foreach (tick_queue[i]) if (tick_queue[i] <= now) ticks++;
    if (ticks - refreshed > worst_debt) worst_debt = int'(ticks - refreshed);
  endfunction

  // A REF below the pull-in limit is carried out but not counted. Only the sequencer (before
  // SRE) and the timing-safe cadence may issue one. While a tick may or may not have happened,
  // the design may or may not have counted a REF, so every history that the tick times allow
  // is followed, and a REF beyond the limit is reported only if it is beyond in all of them.
  function void refresh_counted(longint t);
    refresh_history_t next[$];
    bit               all_beyond = 1;
    longint           least = 0;
    if (!refresh_on) return;
    foreach (histories[i]) begin
      longint first = histories[i].ticks > ticks_late ? histories[i].ticks : ticks_late;
      for (longint k = first; k <= ticks_early; k++) begin
        refresh_history_t item;
        bit               known = 0;
        item.ticks   = k;
        item.counted = histories[i].counted;
        item.beyond  = 0;
        if (k - item.counted - 1 >= -pullin_limit()) item.counted++;
        else item.beyond = !cfg.prac_cfg.ts_en;
        if (!item.beyond) all_beyond = 0;
        else if (least == 0 || item.counted + 1 - k < least) least = item.counted + 1 - k;
        foreach (next[j])
        if (next[j].ticks == item.ticks && next[j].counted == item.counted &&
            next[j].beyond == item.beyond)
          known = 1;
        if (!known) next.push_back(item);
      end
    end
    histories = next;
    if (all_beyond && histories.size() > 0)
      pullin_excess = $sformatf(
        "refresh at CK %0d pulls in %0d, beyond the pull-in limit %0d", t, least, pullin_limit()
      );
    if (ticks_early - refreshed - 1 < -pullin_limit()) return;
    refreshed++;
    if (ticks - refreshed < lowest_debt) lowest_debt = int'(ticks - refreshed);
  endfunction

  // A REF beyond the limit is the self-refresh entry's when an SRE follows it. Otherwise the
  // histories in which it was beyond are dropped, unless none is left after a reported one.
  function void settle_histories(bit self_refresh);
    refresh_history_t kept[$];
    foreach (histories[i]) if (self_refresh || !histories[i].beyond) kept.push_back(histories[i]);
    if (kept.size() == 0) kept = histories;
    foreach (kept[i]) kept[i].beyond = 0;
    histories = kept;
  endfunction

  // the limits as the refresh engine reads its fields
  function int postpone_limit();
    if (cfg.ref_cfg.postpone_max == 0) return 1;
    return cfg.ref_cfg.postpone_max > 8 ? 8 : int'(cfg.ref_cfg.postpone_max);
  endfunction

  function int pullin_limit();
    return cfg.ref_cfg.pullin_max > 8 ? 8 : int'(cfg.ref_cfg.pullin_max);
  endfunction

  // a rank at its postponement limit, as every tick count sees it
  function bit refresh_urgent();
    return refresh_on && ticks_late - refreshed >= postpone_limit();
  endfunction

  // CK at which a window that would open at s really opens for this rank
  function longint window_start(longint s);
    if (s >= busy_start && s < busy_until) return busy_until;
    if (in_xs(s)) return last_srx + longint'(cfg.tim.t_xs);
    return s;
  endfunction

  function bit in_xs(longint t);
    return t >= last_srx && t < last_srx + longint'(cfg.tim.t_xs);
  endfunction

  function void corrupt(dram_key_t key, burst_t error);
    tmc_tb_burst damaged = new(read_burst(key).data ^ error, 1);
    storage[key] = damaged;
  endfunction
endclass
