// DDR5 rank model with its timing checker
class tmc_tb_ddr5_device;
  typedef enum int {
    POWER_ACTIVE,
    POWER_DOWN,
    POWER_SELF_REFRESH
  } power_e;

  localparam int BANKS = 32;
  // the controller's own share of the alert quiet time (Interface, Alert quiet time)
  localparam int ALERT_CTRL_CK = 16;
  localparam int GROUPS = 8;
  localparam int RAA_LIMIT = 2047;
  localparam int RAA_LAG_CK = 40;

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
  longint             raa_over_ck;
  longint             raa_rfms;
  longint             refsb_lowered;
  longint             activates;
  longint             refreshes;
  longint             rfms;

  // refresh phase and debt of the Interface document, updated at the end of every cycle
  bit                 refresh_on;
  bit                 refresh_held;
  longint             refresh_from;
  int                 phase;
  int                 debt;
  bit                 tick_now;
  int                 refs_now;
  longint             ticks;
  longint             last_tick;
  bit                 urgent_lag;
  bit                 round_done   [         4];
  bit                 hot;
  int                 worst_debt;
  int                 lowest_debt;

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
    raa_over_ck = LONG_AGO;
    refresh_on = 0;
    refresh_held = 0;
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
          if (raa[b] < RAA_LIMIT) raa[b]++;
          if (raa[b] > raa_worst) raa_worst = raa[b];
          if (raa_over()) raa_over_ck = t;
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
          if (raa_over()) raa_rfms++;
          raa_lower(-1, int'(cfg.prac_cfg.raa_rfm_dec), t);
        end else begin
          refreshes++;
          refresh_counted(t, 1);
          raa_lower(-1, int'(cfg.prac_cfg.raa_ref_dec), t);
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
        raa_lower(int'(cmd.ba), int'(cfg.prac_cfg.raa_ref_dec), t);
        rule(!round_done[cmd.ba], $sformatf("REFsb of bank %0d twice in one round", cmd.ba));
        if (refresh_on) round_done[cmd.ba] = 1;
        refresh_counted(t, refresh_on && round_complete());
        if (round_complete()) foreach (round_done[i]) round_done[i] = 0;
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

  // Rolling activation counts of the controller. A REFab or RFMab lowers every bank (bank
  // index -1), a REFsb only bank ba of every bank group.
  function void raa_lower(int bank_index, int amount, longint t);
    bit lowered = 0;
    if (raa_over()) raa_over_ck = t;
    for (int b = 0; b < BANKS; b++) begin
      if (bank_index >= 0 && b % 4 != bank_index) continue;
      if (raa[b] > 0 && amount > 0) lowered = 1;
      raa[b] = raa[b] > amount ? raa[b] - amount : 0;
    end
    if (lowered && bank_index >= 0) refsb_lowered++;
  endfunction

  function bit raa_over();
    if (!cfg.prac_cfg.raa_en) return 0;
    foreach (raa[b]) if (raa[b] >= int'(cfg.prac_cfg.raa_imt)) return 1;
    return 0;
  endfunction

  // The RAA request runs a few cycles behind the counts, so an RFMab may still come just after
  // a REF has taken the last bank below the initial threshold.
  function bit raa_rfm_due(longint t);
    return raa_over() || t - raa_over_ck <= RAA_LAG_CK;
  endfunction

  function int raa_highest();
    int result = 0;
    foreach (raa[b]) if (raa[b] > result) result = raa[b];
    return result;
  endfunction

  function bit round_complete();
    for (int i = 0; i < (cfg.banks == 32 ? 4 : 2); i++) if (!round_done[i]) return 0;
    return 1;
  endfunction

  // CK by which every constraint started by the commands so far has ended, in the present set
  function longint timing_end();
    longint result = LONG_AGO;
    longint ends[$];
    for (int b = 0; b < BANKS; b++) begin
      ends.push_back(bank_act[b] + cfg.tim.t_rc);
      ends.push_back(bank_act[b] + cfg.tim.t_ras);
      ends.push_back(bank_act[b] + cfg.tim.t_rcd);
      ends.push_back(bank_pre[b] + cfg.tim.t_rp);
      ends.push_back(bank_rd[b] + cfg.tim.t_rtp);
      ends.push_back(bank_wr[b] + cfg.tim.cwl + 8 + cfg.tim.t_wr);
    end
    for (int g = 0; g < GROUPS; g++) begin
      ends.push_back(group_act[g] + cfg.tim.t_rrd_l);
      ends.push_back(group_rd[g] + cfg.tim.t_ccd_l);
      ends.push_back(group_wr[g] + cfg.tim.t_ccd_l_wr);
      ends.push_back(group_wr[g] + cfg.tim.cwl + 8 + cfg.tim.t_wtr_l);
    end
    foreach (refsb_end[i]) ends.push_back(refsb_end[i]);
    if (act_history.size() > 0) ends.push_back(act_history[act_history.size()-1] + cfg.tim.t_faw);
    ends.push_back(last_act + cfg.tim.t_rrd_s);
    ends.push_back(last_rd + cfg.tim.t_ccd_s);
    ends.push_back(last_rd + cfg.tim.t_rdpden);
    ends.push_back(last_wr + cfg.tim.t_ccd_s);
    ends.push_back(last_wr + cfg.tim.cwl + 8 + cfg.tim.t_wtr_s);
    ends.push_back(last_wr + cfg.tim.t_wrpden);
    ends.push_back(busy_until);
    ends.push_back(last_refsb + cfg.tim.t_refsbrd);
    ends.push_back(last_mrw + cfg.tim.t_mrw);
    ends.push_back(last_mrw + cfg.tim.t_mrd);
    ends.push_back(last_mrr + cfg.tim.t_mrr);
    ends.push_back(last_mrr + cfg.tim.t_rdpden);
    ends.push_back(last_mpc + cfg.tim.t_mrd);
    ends.push_back(last_pde + cfg.tim.t_cpded);
    ends.push_back(last_pdx + cfg.tim.t_xp);
    ends.push_back(last_srx + cfg.tim.t_xs);
    foreach (ends[i]) if (ends[i] > result) result = ends[i];
    return result;
  endfunction

  // History dropped at a timing set copy, after every constraint in it has ended. Bank and
  // power state, the alert quiet timer and the refresh debt stay.
  function void drop_history();
    for (int b = 0; b < BANKS; b++) begin
      bank_act[b] = LONG_AGO;
      bank_pre[b] = LONG_AGO;
      bank_rd[b]  = LONG_AGO;
      bank_wr[b]  = LONG_AGO;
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
  endfunction

  // A device in DRAM reset closes its banks, drops its timing history, mode registers and row
  // counts, and leaves any power state. The storage stays, because nothing reads it before the
  // controller writes it again.
  function void dram_reset();
    for (int b = 0; b < BANKS; b++) begin
      open[b]        = 0;
      column_seen[b] = 0;
      row_count[b].delete();
    end
    drop_history();
    foreach (mode_register[i]) mode_register[i] = '0;
    quiet_load      = LONG_AGO;
    quiet_from_auto = 0;
    power           = POWER_ACTIVE;
    rows_over       = 0;
    alert           = 0;
    foreach (raa[b]) raa[b] = 0;
    raa_over_ck     = LONG_AGO;
    foreach (round_done[i]) round_done[i] = 0;
  endfunction

  // refresh debt
  function void restart_debt(longint t);
    phase        = rank == 1 ? int'(cfg.tim.t_refi) / 2 : 0;
    debt         = 0;
    tick_now     = 0;
    refs_now     = 0;
    ticks        = 0;
    last_tick    = LONG_AGO;
    urgent_lag   = 0;
    worst_debt   = 0;
    lowest_debt  = 0;
    foreach (round_done[i]) round_done[i] = 0;
  endfunction

  // The engine sees the enable from the cycle after the write's access phase. An enable
  // written during a hold counts only once the hold ends.
  function void start_refresh(longint first_cycle);
    restart_debt(0);
    refresh_on   = 1;
    refresh_from = refresh_held ? NEVER : first_cycle;
  endfunction

  // While the DRAM reset is asserted or the sequencer is parked, the phase and debt keep their
  // start values.
  function void hold_refresh();
    restart_debt(0);
    refresh_held = 1;
    refresh_from = NEVER;
  endfunction

  function void release_refresh(longint first_cycle);
    restart_debt(0);
    refresh_held = 0;
    refresh_from = first_cycle;
  endfunction

  function void stop_refresh();
    refresh_on = 0;
    restart_debt(0);
  endfunction

  // Phase step of one cycle, before the commands of that cycle. The power state is the one
  // the engine sees, which changes in the cycle after PDE, PDX, SRE or SRX, so the cycle of an
  // SRE still counts and the cycle of an SRX does not. temp_high is the flag after the
  // synchronizer.
  function void advance_refresh(longint cycle, bit temp_high);
    tick_now = 0;
    refs_now = 0;
    if (!refresh_on || cycle < refresh_from) return;
    hot = temp_high;
    if (power == POWER_SELF_REFRESH) begin
      phase = 0;
      return;
    end
    phase += temp_high ? 16 : 8;
    if (phase >= int'(cfg.tim.t_refi)) begin
      phase -= int'(cfg.tim.t_refi);
      tick_now  = 1;
      last_tick = cycle;
      ticks++;
    end
  endfunction

  // A REFab, or a REFsb that completes its round, counts in the cycle it is on the slots. Any
  // REF on the slots at the pull-in limit without a tick in its cycle is a failure, a REFsb
  // that leaves its round open included, unless the timing-safe cadence issued it.
  function void refresh_counted(longint t, bit counts);
    if (!refresh_on) return;
    if (counts) refs_now++;
    if (debt + (tick_now ? 1 : 0) - refs_now - (counts ? 0 : 1) >= -pullin_limit()) return;
    if (cfg.prac_cfg.ts_en) return;
    violations.push_back($sformatf(
                         "REF at CK %0d with the debt at the pull-in limit -%0d", t, pullin_limit()
                         ));
  endfunction

  // End of the cycle: a tick and a REF cancel, a tick at the postponement limit is lost and a
  // REF at the pull-in limit is not counted.
  function void finish_refresh(longint cycle);
    int next;
    if (!refresh_on) return;
    urgent_lag = debt >= postpone_limit();
    next = debt + (tick_now ? 1 : 0) - refs_now;
    if (next > postpone_limit() && !cfg.prac_cfg.ts_en) begin
      violations.push_back($sformatf(
                           "refresh tick in cycle %0d lost with the debt at the postponement limit %0d",
                           cycle, postpone_limit()));
    end
    if (next > postpone_limit()) next = postpone_limit();
    if (next < -pullin_limit()) next = -pullin_limit();
    debt = next;
    if (debt > worst_debt) worst_debt = debt;
    if (debt < lowest_debt) lowest_debt = debt;
    tick_now = 0;
    refs_now = 0;
  endfunction

  // debt after the given number of further cycles without a REF, at the present rate
  function int debt_ahead(int cycles);
    int future = phase;
    int result = debt;
    if (!refresh_on || power == POWER_SELF_REFRESH) return debt;
    for (int i = 0; i < cycles; i++) begin
      future += hot ? 16 : 8;
      if (future >= int'(cfg.tim.t_refi)) begin
        future -= int'(cfg.tim.t_refi);
        result++;
      end
    end
    return result;
  endfunction

  // the limits as the refresh engine reads its fields
  function int postpone_limit();
    if (cfg.ref_cfg.postpone_max == 0) return 1;
    return cfg.ref_cfg.postpone_max > 8 ? 8 : int'(cfg.ref_cfg.postpone_max);
  endfunction

  function int pullin_limit();
    return cfg.ref_cfg.pullin_max > 8 ? 8 : int'(cfg.ref_cfg.pullin_max);
  endfunction

  // A rank whose debt was at the postponement limit in the previous cycle. The debt of a
  // cycle is the one left at the end of the cycle before it, so the ACT chosen in the cycle
  // after the tick still goes, and the one in the cycle after the REF does not.
  function bit refresh_urgent();
    return refresh_on && urgent_lag;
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
