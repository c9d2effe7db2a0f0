// Top-level tests of the rolling activation counts under same-bank refresh and DRAM reset
class tmc_tb_raa_test extends tmc_tb_reset_test;
  localparam int ROWS = 6;
  localparam int WAVE = 24;
  localparam int RESTARTS = 6;

  // hot banks, ROWS lines of distinct rows each
  int     target_sc  [$];
  int     target_rank[$];
  int     target_bank[$];
  longint hot_line   [$];
  int     next_target;
  bit     hammer_stop;
  int     alert_rate;

  // counts of the last cycle before a DRAM reset
  int     fall_highest[NUM_SC][MAX_RANKS];
  int     fall_near   [NUM_SC][MAX_RANKS];
  int     fall_row    [NUM_SC][MAX_RANKS];
  longint rfms_at_fall[NUM_SC][MAX_RANKS];
  longint raa_at_fall [NUM_SC][MAX_RANKS];

  function new(tmc_tb_env env);
    super.new(env);
  endfunction

  virtual task dispatch(string test, output bit known);
    known = 1;
    case (test)
      "raa_same_bank_refresh":  test_raa_same_bank_refresh();
      "raa_dram_reset":         test_raa_dram_reset();
      "raa_dram_reset_restart": test_raa_dram_reset_restart();
      "checker_selftest": begin
        raa_selftest();
        super.dispatch(test, known);
      end
      default:                  super.dispatch(test, known);
    endcase
  endtask

  // PRAC-2 with a low device threshold, the rolling counts on and closed pages, so that every
  // access is an ACT
  function void raa_on(int imt, int mmt, int rfm_dec, int ref_dec, int threshold);
    tmc_tb_config cfg = env.cfg;
    int           value;
    prac_on(2);
    if (!$test$plusargs("alert_threshold")) cfg.alert_threshold = threshold;
    if (!$test$plusargs("random_alert")) cfg.random_alert = 1000;
    alert_rate = cfg.random_alert;
    if ($value$plusargs("raa_imt=%d", value)) imt = value;
    if ($value$plusargs("raa_mmt=%d", value)) mmt = value;
    if ($value$plusargs("raa_rfm_dec=%d", value)) rfm_dec = value;
    if ($value$plusargs("raa_ref_dec=%d", value)) ref_dec = value;
    cfg.prac_cfg.raa_en      = 1;
    cfg.prac_cfg.raa_imt     = 11'(imt);
    cfg.prac_cfg.raa_mmt     = 11'(mmt);
    cfg.prac_cfg.raa_rfm_dec = 11'(rfm_dec);
    cfg.prac_cfg.raa_ref_dec = 11'(ref_dec);
    cfg.page_policy          = PAGE_CLOSED;
  endfunction

  function tmc_tb_ddr5_device target_device(int target);
    return env.phys[target_sc[target]].devices[target_rank[target]];
  endfunction

  // One bank per bank address on every rank of both subchannels, each in its own bank group,
  // so that each REFsb of a round lowers a different hot bank.
  function void choose_targets();
    tmc_tb_config cfg = env.cfg;
    int           addresses = cfg.banks == 32 ? 4 : 2;
    int           found [$];
    int           rows  [$];
    int           missing;
    for (int sc = 0; sc < NUM_SC; sc++)
      for (int r = 0; r < cfg.ranks; r++)
        for (int ba = 0; ba < addresses; ba++) begin
          target_sc.push_back(sc);
          target_rank.push_back(r);
          target_bank.push_back(((2 * ba + r) % 8) * 4 + ba);
        end
    foreach (target_sc[t]) found.push_back(0);
    hot_line.delete();
    for (int i = 0; i < target_sc.size() * ROWS; i++) begin
      hot_line.push_back(-1);
      rows.push_back(-1);
    end
    missing = target_sc.size() * ROWS;
    for (int tries = 0; tries < 2_000_000 && missing > 0; tries++) begin
      longint    line = random_line();
      dram_loc_t loc = cfg.decode(line);
      int        bank = int'(loc.addr.bg) * 4 + int'(loc.addr.ba);
      foreach (target_sc[t]) begin
        bit seen = 0;
        if (loc.sc != target_sc[t] || int'(loc.addr.rank) != target_rank[t] ||
            bank != target_bank[t] || found[t] == ROWS)
          continue;
        for (int k = 0; k < found[t]; k++) if (rows[t*ROWS+k] == int'(loc.addr.row)) seen = 1;
        if (seen) break;
        hot_line[t*ROWS+found[t]] = line;
        rows[t*ROWS+found[t]]     = int'(loc.addr.row);
        found[t]++;
        missing--;
        break;
      end
    end
    if (missing > 0) tmc_tb_log::fail($sformatf("%0d hot lines not found", missing));
    tmc_tb_log::info($sformatf("%0d hot banks of %0d rows", target_sc.size(), ROWS));
  endfunction

  // Single-line bursts to the hot banks in turn, a quarter of them full-line writes, with at
  // most WAVE bursts pending. The limit keeps what is left over at a DRAM reset small.
  task hammer(int bursts);
    for (int n = 0; n < bursts; n++) begin
      int     t = next_target;
      int     port = n % NUM_PORTS;
      longint line = hot_line[t*ROWS+$urandom_range(0, ROWS-1)];
      while (env.pending() >= WAVE && !hammer_stop) @(env.tick);
      if (hammer_stop) break;
      next_target = (next_target + 1) % target_sc.size();
      send(port, make($urandom_range(0, 3) == 0, port, line << 6, 1, 5, AXI_BURST_INCR));
    end
  endtask

  function longint total_raa_rfms();
    longint total = 0;
    foreach (env.phys[sc]) for (int r = 0; r < env.cfg.ranks; r++)
      total += env.phys[sc].devices[r].raa_rfms;
    return total;
  endfunction

  function longint total_met();
    longint total = 0;
    foreach (env.phys[sc]) total += env.phys[sc].obligations_met;
    return total;
  endfunction

  // hammer until the counts have crossed the initial threshold and an Alert has been answered
  task build_counts(longint raa_target, longint met_target, string what);
    longint start = env.cycle;
    hammer_stop = 0;
    fork
      hammer(1_000_000);
    join_none
    while (total_raa_rfms() < raa_target || total_met() < met_target) begin
      @(env.tick);
      if (env.cycle - start > 100000)
        tmc_tb_log::fail($sformatf("%s: %0d RAA RFMab and %0d obligations met after %0d cycles",
                                   what, total_raa_rfms(), total_met(), env.cycle - start));
    end
  endtask

  function int hot_highest();
    int result = 0;
    foreach (target_sc[t]) if (target_device(t).raa[target_bank[t]] > result)
      result = target_device(t).raa[target_bank[t]];
    return result;
  endfunction

  // The RFMab that crossed the count target have just lowered every bank, so the hammering goes
  // on until a hot bank is back within two of the initial threshold.
  task near_threshold(string what);
    longint start = env.cycle;
    while (hot_highest() < int'(env.cfg.prac_cfg.raa_imt) - 2) begin
      @(env.tick);
      if (env.cycle - start > 20000)
        tmc_tb_log::fail($sformatf("%s: no hot bank came near the initial threshold", what));
    end
  endtask

  // PRAC-1, a small RFM amount and no pull-in keep the counts high through the quiesce before
  // a DRAM reset, where RFMab and opportunistic REF would lower them.
  function void reset_settings();
    raa_on(20, 28, 3, 2, 24);
    if (!$test$plusargs("rfm_count")) env.cfg.prac_cfg.rfm_count = 1;
    if (!$test$plusargs("pullin_max")) env.cfg.ref_cfg.pullin_max = 0;
  endfunction

  // counts as they stood in the last cycle with the pin high
  task watch_fall();
    forever begin
      @(env.tick);
      foreach (env.phys[sc]) begin
        if (env.phys[sc].dram_reset_low) continue;
        for (int r = 0; r < env.cfg.ranks; r++) begin
          tmc_tb_ddr5_device device = env.phys[sc].devices[r];
          int                near = 0;
          int                highest_row = 0;
          foreach (device.raa[b])
          if (2 * device.raa[b] >= int'(env.cfg.prac_cfg.raa_imt)) near++;
          for (int b = 0; b < tmc_tb_ddr5_device::BANKS; b++)
            foreach (device.row_count[b][row])
              if (int'(device.row_count[b][row]) > highest_row) highest_row = int'(device.row_count[b][row]);
          fall_highest[sc][r] = device.raa_highest();
          fall_near[sc][r]    = near;
          fall_row[sc][r]     = highest_row;
        end
      end
    end
  endtask

  task clear_raa_irq();
    apb_write(IRQ_RAW_OFFSET, 32'(3) << IRQ_RAW_RAA_RFM_LSB);
  endtask

  // IRQ_RAW.raa_rfm of each subchannel against the RFMab that the model saw with a bank at
  // the initial threshold since the given counts
  task expect_raa_irq(longint since[NUM_SC][MAX_RANKS], string what);
    bit [31:0] raw;
    bit [ 1:0] pending;
    apb_read(IRQ_RAW_OFFSET, raw);
    pending = raw[IRQ_RAW_RAA_RFM_LSB+:IRQ_RAW_RAA_RFM_W];
    foreach (env.phys[sc]) begin
      longint seen = 0;
      for (int r = 0; r < env.cfg.ranks; r++) seen += env.phys[sc].devices[r].raa_rfms - since[sc][r];
      if (pending[sc] != (seen > 0))
        tmc_tb_log::fail($sformatf(
                         "%s: IRQ_RAW.raa_rfm of subchannel %0d is %0d, the model saw %0d RFMab with a bank at the initial threshold",
                         what, sc, pending[sc], seen));
    end
  endtask

  task expect_no_obligation(string what);
    bit [31:0] status;
    apb_read(PRAC_STATUS_OFFSET, status);
    if (status[PRAC_STATUS_OBLIGATION0_LSB+:2] != 0 || status[PRAC_STATUS_OBLIGATION1_LSB+:2] != 0)
      tmc_tb_log::fail($sformatf("%s: PRAC_STATUS %08h shows an open obligation", what, status));
    foreach (env.phys[sc])
      if (env.phys[sc].obligations_open())
        tmc_tb_log::fail($sformatf("%s: obligation of subchannel %0d still open", what, sc));
  endtask

  // In the first cycles of a DRAM reset: the counts that were there, then nothing left of them
  task check_fall(string what);
    int near = 0;
    int highest = 0;
    int highest_row = 0;
    foreach (env.phys[sc])
    for (int r = 0; r < env.cfg.ranks; r++) begin
      tmc_tb_ddr5_device device = env.phys[sc].devices[r];
      near += fall_near[sc][r];
      if (fall_highest[sc][r] > highest) highest = fall_highest[sc][r];
      if (fall_row[sc][r] > highest_row) highest_row = fall_row[sc][r];
      if (device.raa_highest() != 0 || device.rows_over != 0 || device.alert)
        tmc_tb_log::fail($sformatf(
                         "%s: rank %0d of subchannel %0d keeps RAA count %0d, %0d rows over the threshold, Alert %0d",
                         what, r, sc, device.raa_highest(), device.rows_over, device.alert));
      for (int b = 0; b < tmc_tb_ddr5_device::BANKS; b++)
        if (device.row_count[b].size() != 0)
          tmc_tb_log::fail($sformatf("%s: rank %0d of subchannel %0d keeps row counts of bank %0d",
                                     what, r, sc, b));
      rfms_at_fall[sc][r] = device.rfms;
      raa_at_fall[sc][r]  = device.raa_rfms;
    end
    tmc_tb_log::info($sformatf(
                     "%s: highest RAA count %0d, %0d banks at half the initial threshold or above, highest row count %0d",
                     what, highest, near, highest_row));
    require_case({what, ": banks near the initial threshold at the DRAM reset"}, near);
  endtask

  // Traffic stops and the PHY raises no Alert of its own from here to the end of the light
  // phase, so no RFMab is due after the reset unless a count reaches the initial threshold.
  function void stop_hammer();
    hammer_stop          = 1;
    env.cfg.random_alert = 0;
  endfunction

  // Reads that bring every hot bank to one below the initial threshold as the model counts.
  // Counts that survived the reset in the controller would reach the threshold and draw an
  // RFMab, or block the ACTs at the maximum threshold.
  task light_phase(string what);
    int     imt = int'(env.cfg.prac_cfg.raa_imt);
    longint alerts[NUM_SC];
    int     sent = 0;
    wait_idle();
    wait_cycles(64);
    foreach (env.phys[sc]) alerts[sc] = env.phys[sc].alerts_seen;
    foreach (target_sc[t]) begin
      int count = target_device(t).raa[target_bank[t]];
      for (int k = 0; k < imt - 1 - count; k++) begin
        int port = sent % NUM_PORTS;
        send(port, make(0, port, hot_line[t*ROWS+k%ROWS] << 6, 1, 5, AXI_BURST_INCR));
        sent++;
      end
    end
    wait_idle();
    wait_cycles(200);
    foreach (env.phys[sc]) begin
      if (env.phys[sc].alerts_seen != alerts[sc])
        tmc_tb_log::fail($sformatf("%s: Alert on subchannel %0d with no row at the threshold", what,
                                   sc));
      for (int r = 0; r < env.cfg.ranks; r++) begin
        tmc_tb_ddr5_device device = env.phys[sc].devices[r];
        if (device.raa_highest() >= imt)
          tmc_tb_log::fail($sformatf("%s: rank %0d of subchannel %0d reached count %0d", what, r,
                                     sc, device.raa_highest()));
        if (device.rfms != rfms_at_fall[sc][r])
          tmc_tb_log::fail($sformatf(
                           "%s: %0d RFMab to rank %0d of subchannel %0d after the DRAM reset, with no Alert and every count below %0d",
                           what, device.rfms - rfms_at_fall[sc][r], r, sc, imt));
      end
    end
    expect_raa_irq(raa_at_fall, what);
    expect_no_obligation(what);
    tmc_tb_log::info($sformatf("%s: %0d reads after the reset, no RFMab", what, sent));
    env.cfg.random_alert = alert_rate;
  endtask

  // Once traffic has stopped, every RAA request is served, so no bank of an awake rank stays at
  // the initial threshold.
  task check_counts_settled(string what);
    int busy = env.cfg.tim.t_rfm > env.cfg.tim.t_rfc ? env.cfg.tim.t_rfm : env.cfg.tim.t_rfc;
    wait_idle();
    wait_obligations();
    wait_cycles(4 * ((busy + 7) / 8) + 200);
    foreach (env.phys[sc])
    for (int r = 0; r < env.cfg.ranks; r++) begin
      tmc_tb_ddr5_device device = env.phys[sc].devices[r];
      if (device.power == tmc_tb_ddr5_device::POWER_ACTIVE &&
          device.raa_highest() >= int'(env.cfg.prac_cfg.raa_imt))
        tmc_tb_log::fail($sformatf(
                         "%s: rank %0d of subchannel %0d idle with count %0d, initial threshold %0d",
                         what, r, sc, device.raa_highest(), env.cfg.prac_cfg.raa_imt));
    end
  endtask

  function void report_raa(string tag);
    int     worst = 0;
    longint rfms = 0;
    longint raa_rfms = 0;
    longint refsbs = 0;
    longint lowered = 0;
    foreach (env.phys[sc]) begin
      if (env.phys[sc].command_count.exists(CMD_REFSB)) refsbs += env.phys[sc].command_count[CMD_REFSB];
      for (int r = 0; r < env.cfg.ranks; r++) begin
        tmc_tb_ddr5_device device = env.phys[sc].devices[r];
        if (device.raa_worst > worst) worst = device.raa_worst;
        rfms += device.rfms;
        raa_rfms += device.raa_rfms;
        lowered += device.refsb_lowered;
      end
    end
    $display("METRIC raa_%s worst %0d bound %0d rfm %0d raa_rfm %0d refsb %0d refsb_lowered %0d",
             tag, worst, env.cfg.prac_cfg.raa_mmt, rfms, raa_rfms, refsbs, lowered);
  endfunction

  // Same-bank refresh with PRAC on and the ABO window widened until REFsb fits, hot banks on
  // every bank address
  task test_raa_same_bank_refresh();
    tmc_tb_config cfg = env.cfg;
    int           bursts = 3000;
    int           drain;
    longint       none  [NUM_SC][MAX_RANKS];
    bit    [31:0] word;
    void'($value$plusargs("bursts=%d", bursts));
    raa_on(20, 28, 12, 8, 12);
    cfg.ref_cfg.same_bank = 1;
    drain = cfg.tim.t_ras + cfg.tim.t_rp;
    if (cfg.tim.cwl + 8 + cfg.tim.t_wr + cfg.tim.t_rp > drain)
      drain = cfg.tim.cwl + 8 + cfg.tim.t_wr + cfg.tim.t_rp;
    if (cfg.tim.t_rfcsb + drain > cfg.tim.t_abo)
      tmc_tb_log::fail($sformatf("raa_same_bank_refresh needs +t_abo of at least %0d",
                                 cfg.tim.t_rfcsb + drain));
    foreach (none[sc, r]) none[sc][r] = 0;
    choose_targets();
    wait_reset_release();
    program_registers();
    backpressure(100, 100);
    hammer_stop = 0;
    hammer(bursts);
    check_counts_settled("same-bank refresh");

    foreach (env.phys[sc]) begin
      if (!env.phys[sc].command_count.exists(CMD_REFSB))
        tmc_tb_log::fail($sformatf("no REFsb on subchannel %0d", sc));
      apb_read(REF_STATUS_OFFSET + 12'(REF_STATUS_STRIDE * sc), word);
      if (word[REF_STATUS_FALLBACK_LSB])
        tmc_tb_log::fail($sformatf("REF_STATUS%0d %08h: all-bank fallback", sc, word));
    end
    apb_read(IRQ_RAW_OFFSET, word);
    if (word[IRQ_RAW_REFSB_FALLBACK_LSB+:2] != 0)
      tmc_tb_log::fail($sformatf("IRQ_RAW %08h: REFsb fallback raised", word));
    expect_raa_irq(none, "same-bank refresh");
    report_raa({"same_bank_", speed()});
    report_abo({"raa_sb_", speed()});
    report_refresh({"raa_sb_", speed()});
    require_case("RFMab with a bank at the initial threshold", total_raa_rfms());
    begin
      longint lowered = 0;
      foreach (env.phys[sc])
        for (int r = 0; r < cfg.ranks; r++) lowered += env.phys[sc].devices[r].refsb_lowered;
      require_case("REFsb that lowered a count", lowered);
    end
  endtask

  // Counts built under PRAC and RAA, an Alert forced just before DRAM_RESET is written under
  // traffic, then release and cold start. Every count must start again from zero.
  task test_raa_dram_reset();
    tmc_tb_config cfg = env.cfg;
    longint       written_at;
    bit    [31:0] status;
    reset_settings();
    choose_targets();
    wait_reset_release();
    program_registers();
    fork
      watch_dram_reset();
      watch_fall();
    join_none
    backpressure(100, 100);
    build_counts(6, 2, "before the DRAM reset");
    near_threshold("before the DRAM reset");

    foreach (env.phys[sc]) void'(force_alert(sc));
    wait_cycles(4);
    foreach (env.phys[sc])
      tmc_tb_log::info($sformatf("subchannel %0d: obligation open at the DRAM_RESET write: %0d", sc,
                                 env.phys[sc].obligations_open()));
    traffic_running("DRAM reset");
    stop_hammer();
    apb_write(DRAM_RESET_OFFSET, 32'h0);
    written_at = env.cycle;
    do apb_read(SEQ_STATUS_OFFSET, status);
    while (status[SEQ_STATUS_INIT_DONE_LSB] && env.cycle - written_at < 40000);
    wait_dram_reset(1, 40000, "DRAM_RESET written");
    check_fall("DRAM_RESET");
    wait_cycles(2);
    expect_no_obligation("DRAM reset asserted");
    clear_raa_irq();

    // an Alert while the pin is low opens nothing
    void'(force_alert(0));
    wait_cycles(DRAM_RESET_CYCLES);
    foreach (env.phys[sc]) env.phys[sc].expect_program(cfg.cold_program, 0, 1);
    apb_write(DRAM_RESET_OFFSET, 32'h3);
    apb_write(SEQ_CMD_OFFSET, 32'(1) << SEQ_CMD_COLD_START_LSB);
    wait_sequencer("cold start after the DRAM reset", 200000);
    apb_expect(SEQ_STATUS_OFFSET, 32'(1) << SEQ_STATUS_INIT_DONE_LSB,
               32'(1) << SEQ_STATUS_INIT_DONE_LSB, "init done after the DRAM reset");
    light_phase("after DRAM_RESET");

    hammer_stop = 0;
    hammer(1500);
    check_counts_settled("after DRAM_RESET");
    expect_raa_irq(raa_at_fall, "after DRAM_RESET");
    if (total_raa_rfms() == 0) tmc_tb_log::fail("no RFMab from the rolling counts");
    begin
      longint after = 0;
      foreach (env.phys[sc]) for (int r = 0; r < cfg.ranks; r++)
        after += env.phys[sc].devices[r].raa_rfms - raa_at_fall[sc][r];
      require_case("RFMab from counts built after the DRAM reset", after);
    end
    report_raa({"dram_reset_", speed()});
    report_abo({"raa_reset_", speed()});
    report_refresh("raa_dram_reset");
  endtask

  // Cold restarts under traffic whose program holds DRAM reset with a RESET instruction right
  // after an MRW. An Alert edge is placed 1 to RESTARTS cycles after that MRW, so it falls just
  // before, at or inside the start of the reset.
  task test_raa_dram_reset_restart();
    tmc_tb_config cfg = env.cfg;
    longint       in_reset = 0;
    longint       dropped = 0;
    reset_settings();
    cfg.cold_program.delete();
    cfg.cold_program.push_back(tmc_tb_config::instruction(SEQ_MRW, 8'd0, 8'h08));
    cfg.cold_program.push_back(tmc_tb_config::instruction(SEQ_RESET, 8'd0, 8'd0, RESET_WAIT));
    cfg.cold_program.push_back(tmc_tb_config::instruction(SEQ_WAIT, 8'd0, 8'd0, 40, '0, '0));
    cfg.cold_program.push_back(tmc_tb_config::instruction(SEQ_MRW, 8'd0, 8'h08));
    cfg.cold_program.push_back(tmc_tb_config::instruction(SEQ_MRW, 8'd8, 8'h08));
    cfg.cold_program.push_back(tmc_tb_config::instruction(SEQ_MPC, 8'd0, 8'h05));
    cfg.cold_program.push_back(tmc_tb_config::instruction(SEQ_WAIT, 8'd0, 8'd0, QUIET_WAIT));
    cfg.cold_program.push_back(tmc_tb_config::instruction(SEQ_MPC, 8'd0, 8'h04));
    cfg.cold_program.push_back(tmc_tb_config::instruction(SEQ_WAIT, 8'd0, 8'd0, 16));
    cfg.cold_program.push_back(tmc_tb_config::instruction(SEQ_END, 8'd0, 8'd0));
    mask_ranks(cfg.cold_program);
    choose_targets();
    wait_reset_release();
    program_registers();
    fork
      watch_dram_reset();
      watch_fall();
    join_none
    backpressure(100, 100);

    for (int k = 1; k <= RESTARTS; k++) begin
      string what = $sformatf("cold restart %0d", k);
      build_counts(total_raa_rfms() + 4, total_met() + 1, what);
      near_threshold(what);
      traffic_running(what);
      stop_hammer();
      foreach (env.phys[sc]) begin
        env.phys[sc].expect_program(cfg.cold_program, 0, 1);
        env.phys[sc].place_edge("MRW", cfg.ranks, k);
      end
      apb_write(SEQ_CMD_OFFSET, 32'(1) << SEQ_CMD_COLD_START_LSB);
      wait_dram_reset(1, 40000, what);
      check_fall(what);
      wait_cycles(2);
      expect_no_obligation({what, ", RESET"});
      clear_raa_irq();
      wait_sequencer(what, 400000);
      foreach (env.phys[sc])
        if (env.phys[sc].edge_armed)
          tmc_tb_log::fail($sformatf("%s: no Alert edge placed on subchannel %0d", what, sc));
      light_phase(what);
    end
    foreach (env.phys[sc]) begin
      in_reset += env.phys[sc].alerts_in_dram_reset;
      dropped += env.phys[sc].obligations_dropped;
    end
    $display("METRIC raa_restart_alerts in_reset %0d dropped %0d restarts %0d", in_reset, dropped,
             RESTARTS);
    require_case("Alerts that the RESET instruction kept from opening or dropped",
                 in_reset + dropped);

    hammer_stop = 0;
    hammer(1000);
    check_counts_settled("after the last cold restart");
    report_raa({"dram_reset_restart_", speed()});
    report_abo({"raa_restart_", speed()});
    report_refresh("raa_dram_reset_restart");
  endtask

  // The RAA rules of the checker, each broken once on a fresh PHY model. ACT and PREpb pairs
  // go 16 cycles apart, which keeps every timing of the self-test set.
  function void raa_selftest();
    int            cases = 0;
    tmc_prac_cfg_t prac = env.cfg.prac_cfg;
    int            maintenance = env.cfg.maintenance;
    tmc_phy_cmd_t  act = command(CMD_ACT, 0, 0, 0, 1, 1);
    tmc_phy_cmd_t  pre = command(CMD_PREPB, 0, 0, 0, 1, 0);
    tmc_phy_cmd_t  rfm = command(CMD_RFMAB, 0, 0, 0, 0, 0);
    tmc_phy_cmd_t  refsb0 = command(CMD_REFSB, 0, 0, 0, 0, 0);
    tmc_phy_cmd_t  refsb1 = command(CMD_REFSB, 0, 0, 0, 1, 0);
    tmc_tb_log::capture      = 1;
    env.cfg.maintenance      = 1;
    env.cfg.prac_cfg         = '0;
    env.cfg.prac_cfg.raa_en  = 1;
    env.cfg.prac_cfg.raa_imt = 2;
    env.cfg.prac_cfg.raa_mmt = 8;
    env.cfg.prac_cfg.raa_rfm_dec = 2;
    env.cfg.prac_cfg.raa_ref_dec = 2;

    reset_script(fresh_phy(), '{act, pre, rfm}, '{0, 5, 30}, -1, -1);
    expect_caught("RAA RFMab with every count below the initial threshold", "initial threshold",
                  cases);
    reset_script(fresh_phy(), '{act, pre, act, pre, rfm}, '{0, 5, 16, 21, 40}, -1, -1);
    expect_clean("RAA RFMab with a bank at the initial threshold", cases);
    reset_script(fresh_phy(), '{act, pre, act, pre, refsb0, rfm}, '{0, 5, 16, 21, 40, 50}, -1, -1);
    expect_clean("RAA RFMab after a REFsb of another bank address", cases);
    reset_script(fresh_phy(), '{act, pre, act, pre, refsb1, rfm}, '{0, 5, 16, 21, 40, 50}, -1, -1);
    expect_caught("RAA RFMab after the REFsb of the counted bank", "initial threshold", cases);
    reset_script(fresh_phy(), '{act, pre, act, pre, rfm}, '{0, 5, 16, 21, 60}, 30, 40);
    expect_caught("RAA RFMab from a count kept through a DRAM reset", "initial threshold", cases);

    env.cfg.prac_cfg    = prac;
    env.cfg.maintenance = maintenance;
    tmc_tb_log::capture = 0;
    tmc_tb_log::info($sformatf("checker self-test of the RAA counts: %0d cases", cases));
  endfunction
endclass
