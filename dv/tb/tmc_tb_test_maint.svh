// Top-level tests of the PRAC manager and the refresh engine
class tmc_tb_maint_test extends tmc_tb_test;
  bit     forcing;
  longint alert_edges[$];

  function new(tmc_tb_env env);
    super.new(env);
  endfunction

  virtual task dispatch(string test, output bit known);
    known = 1;
    case (test)
      "prac_random":     test_prac_random();
      "alert_postponed": test_alert_postponed();
      "second_alert":    test_second_alert();
      "alert_refresh":   test_alert_refresh();
      "quiet_ref":       test_quiet_ref();
      "timing_safe":     test_timing_safe();
      "throttle":        test_throttle();
      "throttle_scrub":  test_throttle_scrub();
      "raa_mode":        test_raa_mode();
      "temp_double":     test_temp_double();
      "pullin_idle":     test_pullin_idle();
      "batch_throttled": test_batch_throttled();
      "batch_refresh":   test_batch_refresh();
      default:           super.dispatch(test, known);
    endcase
  endtask

  function string speed();
    return env.cfg.is_7600() ? "7600" : "3200";
  endfunction

  // PRAC-N with the device threshold and random PHY Alerts, unless the run sets them
  function void prac_on(int count);
    tmc_tb_config cfg = env.cfg;
    cfg.prac_cfg.prac_en = 1;
    if (!$test$plusargs("rfm_count")) cfg.prac_cfg.rfm_count = 3'(count);
    if (!$test$plusargs("random_alert")) cfg.random_alert = 2000;
    if (!$test$plusargs("alert_threshold")) cfg.alert_threshold = 24;
  endfunction

  // A forced Alert shows on the pin two cycles after it is set and opens its window two
  // cycles later, so the obligations are awaited only after that.
  task full_traffic(int bursts);
    backpressure(100, 100);
    random_traffic(bursts, 66, 0, 1);
    wait_idle();
    forcing = 0;
    wait_cycles(8);
    wait_obligations();
  endtask

  // Raise a PHY Alert pulse of two cycles on the subchannel, starting two cycles from now.
  // Returns 0 while a pulse is on the pin or has just ended, because it would not be a new edge.
  function bit force_alert(int sc);
    tmc_tb_phy_model phy = env.phys[sc];
    longint          now = env.cycle;
    if (now < phy.random_alert_until + 4) return 0;
    if (phy.alert_driven.exists(now) && phy.alert_driven[now]) return 0;
    if (phy.alert_driven.exists(now + 1) && phy.alert_driven[now+1]) return 0;
    phy.random_alert_until = now + 4;
    return 1;
  endfunction

  // One Alert on every subchannel soon after the ports are enabled, and another whenever a
  // subchannel has gone 3000 cycles without one. We keep it that sparse because every Alert
  // reloads the window, and at DDR5-7600 four RFMab take about 560 cycles, so Alerts every few
  // hundred cycles would leave the ranks doing nothing but RFMab.
  task pace_alerts();
    longint next      [NUM_SC];
    longint seen      [NUM_SC];
    bit     first_done[NUM_SC];
    foreach (next[sc]) begin
      next[sc]       = env.cycle + $urandom_range(100, 400);
      seen[sc]       = env.phys[sc].alerts_seen;
      first_done[sc] = 0;
    end
    while (forcing) begin
      @(env.tick);
      foreach (next[sc]) begin
        if (first_done[sc] && env.phys[sc].alerts_seen != seen[sc]) next[sc] = env.cycle + 3000;
        seen[sc] = env.phys[sc].alerts_seen;
        if (env.cycle >= next[sc] && force_alert(sc)) begin
          first_done[sc] = 1;
          next[sc]       = env.cycle + 3000;
        end
      end
    end
  endtask

  // Alerts timed to open their window while a rank's refresh debt, as the device model counts
  // it, is at the postponement limit. At most three per tick and rank, 30 cycles apart, so a
  // design that sits at the limit is not flooded.
  task alerts_at_limit();
    longint seen_ticks[int];
    int     tries     [int];
    longint last      [NUM_SC];
    foreach (last[sc]) last[sc] = 0;
    while (forcing) begin
      @(env.tick);
      foreach (env.phys[sc])
      for (int r = 0; r < env.cfg.ranks; r++) begin
        tmc_tb_ddr5_device device = env.phys[sc].devices[r];
        int                key = sc * 4 + r;
        longint            total = device.ticks;
        if (!seen_ticks.exists(key) || seen_ticks[key] != total) begin
          seen_ticks[key] = total;
          tries[key]      = 0;
        end
        if (device.refresh_on && device.debt_ahead(3) >= device.postpone_limit() &&
            tries[key] < 3 && env.cycle >= last[sc] + 30 && force_alert(
            sc
          )) begin
          last[sc] = env.cycle;
          tries[key]++;
        end
      end
    end
  endtask

  // worst figures over both subchannels
  function void report_abo(string tag);
    int     acts = 0;
    longint first_rfm = 0;
    longint from_reference = 0;
    longint alerts = 0;
    longint met = 0;
    foreach (env.phys[sc]) begin
      tmc_tb_phy_model phy = env.phys[sc];
      if (phy.worst_acts > acts) acts = phy.worst_acts;
      if (phy.worst_first_rfm > first_rfm) first_rfm = phy.worst_first_rfm;
      if (phy.worst_from_reference > from_reference) from_reference = phy.worst_from_reference;
      alerts += phy.alerts_seen;
      met += phy.obligations_met;
    end
    $display("METRIC abo_acts_%s %0d bound %0d alerts %0d obligations %0d", tag, acts,
             env.cfg.prac_cfg.act_limit, alerts, met);
    $display("METRIC abo_first_rfm_ck_%s %0d bound %0d from_reference %0d", tag, first_rfm,
             env.cfg.tim.t_abo, from_reference);
    if (alerts == 0 || met == 0)
      tmc_tb_log::fail(
        $sformatf("%s: %0d Alerts and %0d obligations met, nothing was checked", tag, alerts, met));
  endfunction

  function void report_refresh(string tag);
    int worst = -99;
    int lowest = 99;
    foreach (env.phys[sc])
    for (int r = 0; r < env.cfg.ranks; r++) begin
      tmc_tb_ddr5_device device = env.phys[sc].devices[r];
      if (device.worst_debt > worst) worst = device.worst_debt;
      if (device.lowest_debt < lowest) lowest = device.lowest_debt;
      if (device.refreshes == 0)
        tmc_tb_log::fail($sformatf("%s: rank %0d of subchannel %0d was never refreshed", tag, r, sc
                         ));
    end
    $display("METRIC refresh_debt_%s %0d bound %0d lowest %0d pullin %0d", tag, worst,
             env.cfg.ref_cfg.postpone_max, lowest, env.cfg.ref_cfg.pullin_max);
  endfunction

  function longint sum_counter(string which);
    longint total = 0;
    foreach (env.phys[sc])
    case (which)
      "limit":      total += env.phys[sc].alerts_at_limit;
      "sequence":   total += env.phys[sc].alerts_in_sequence;
      "rfc":        total += env.phys[sc].alerts_in_rfc;
      "rfcsb":      total += env.phys[sc].alerts_in_rfcsb;
      "power_down": total += env.phys[sc].alerts_in_power_down;
      "asleep":     total += env.phys[sc].alerts_all_asleep;
      default:      ;
    endcase
    return total;
  endfunction

  function void require_case(string what, longint count);
    tmc_tb_log::info($sformatf("%s: %0d", what, count));
    if (count == 0) tmc_tb_log::fail({"the corner case never happened: ", what});
  endfunction

  // Under full traffic PRAC-4 with random Alerts keeps the ACT limit, the window and the
  // refresh postponement limit.
  task test_prac_random();
    int    bursts = 300;
    string tag = $sformatf("%s_l%0d", speed(), env.cfg.prac_cfg.act_limit);
    void'($value$plusargs("bursts=%d", bursts));
    prac_on(4);
    wait_reset_release();
    program_registers();
    forcing = 1;
    fork
      pace_alerts();
    join_none
    full_traffic(bursts);
    report_abo(tag);
    report_refresh(tag);
  endtask

  // Postponement limit 1, so every tick leaves the rank urgent, with frequent Alerts and one
  // forced at each tick
  task test_alert_postponed();
    prac_on(2);
    env.cfg.ref_cfg.postpone_max = 1;
    env.cfg.ref_cfg.pullin_max   = 0;
    if (!$test$plusargs("random_alert")) env.cfg.random_alert = 3000;
    wait_reset_release();
    program_registers();
    forcing = 1;
    fork
      alerts_at_limit();
    join_none
    full_traffic(300);
    report_abo({"postponed_", speed()});
    report_refresh({"postponed_", speed()});
    require_case("Alerts with the refresh debt at its limit", sum_counter("limit"));
  endtask

  task test_second_alert();
    prac_on(4);
    if (!$test$plusargs("alert_in_sequence")) env.cfg.alert_in_sequence = 2;
    wait_reset_release();
    program_registers();
    full_traffic(250);
    report_abo({"second_alert_", speed()});
    require_case("Alerts during an RFMab sequence", sum_counter("sequence"));
  endtask

  // Alerts inside tRFC, or inside tRFCsb with +same_bank=1
  task test_alert_refresh();
    prac_on(1);
    env.cfg.alert_in_refresh = 1;
    wait_reset_release();
    program_registers();
    full_traffic(250);
    report_abo({env.cfg.ref_cfg.same_bank ? "refsb_" : "refab_", speed()});
    if (env.cfg.ref_cfg.same_bank) require_case("Alerts inside tRFCsb", sum_counter("rfcsb"));
    else require_case("Alerts inside tRFC", sum_counter("rfc"));
  endtask

  // Closed pages, so REF follows the quiet time of RDA and WRA precharges. Random traffic meets
  // that case only by chance, so a directed read per rank follows it.
  task test_quiet_ref();
    longint count = 0;
    env.cfg.page_policy = PAGE_CLOSED;
    prac_on(1);
    wait_reset_release();
    program_registers();
    full_traffic(300);
    env.cfg.random_alert = 0;
    foreach (env.phys[sc]) for (int r = 0; r < env.cfg.ranks; r++) read_before_tick(sc, r);
    foreach (env.phys[sc])
      foreach (env.phys[sc].devices[r]) count += env.phys[sc].devices[r].refreshes_after_auto;
    report_refresh({"quiet_", speed()});
    require_case("REF right behind an auto-precharge quiet time", count);
  endtask

  // cycle in which the device model next sees a REF to the rank, or -1 after limit cycles
  task wait_refresh(tmc_tb_ddr5_device device, longint limit, output longint seen);
    longint start = env.cycle;
    longint known = device.refreshes;
    seen = -1;
    while (env.cycle - start < limit) begin
      @(env.tick);
      if (device.refreshes != known) begin
        seen = env.cycle;
        return;
      end
    end
  endtask

  // An idle rank that has used up its pull-in takes its next REF one tREFI after the last one,
  // as soon as the tick makes it due. We send one read half a quiet time ahead of that tick, so
  // the REF it brings waits for the quiet time of the RDA precharge and issues at its end.
  task read_before_tick(int sc, int rank);
    tmc_tb_ddr5_device device = env.phys[sc].devices[rank];
    longint            period = env.cfg.tim.t_refi / 8;
    longint            settle = env.cfg.tim.t_rfc / 8 + 16;
    longint            quiet;
    longint            seen;
    longint            sent;
    longint            line;
    dram_loc_t         loc;

    quiet = (longint'(env.cfg.tim.t_rcd) + env.cfg.tim.t_rtp + env.cfg.tim.t_alert_quiet +
             tmc_tb_ddr5_device::ALERT_CTRL_CK) / 8;
    if (env.cfg.ref_cfg.pullin_max == 0)
      tmc_tb_log::fail("quiet_ref needs a pull-in limit above 0 for its directed read");

    // pull-in used up
    do begin
      wait_refresh(device, settle, seen);
    end while (seen >= 0);

    wait_refresh(device, period + settle, seen);
    if (seen < 0) begin
      tmc_tb_log::fail($sformatf(
                       "idle rank %0d of subchannel %0d got no REF within a tREFI", rank, sc));
      return;
    end

    // one line of this rank
    do begin
      line = random_line();
      loc  = env.cfg.decode(line[LINE_ADDR_W-1:0]);
    end while (loc.sc != sc || int'(loc.addr.rank) != rank);

    sent = seen + period - quiet / 2;
    while (env.cycle < sent) @(env.tick);
    send(0, make(0, 0, line << 6, 1, 5, AXI_BURST_INCR));
    wait_idle();
    while (env.cycle < seen + period + quiet + 16) @(env.tick);
    tmc_tb_log::info($sformatf(
                     "subchannel %0d rank %0d: read in cycle %0d, quiet end at CK %0d",
                     sc,
                     rank,
                     sent,
                     device.quiet_end()
                     ));
  endtask

  // Cadence RFMab and REF times from the cycle the mode was entered, under heavy traffic and
  // then, after a reset, under a light trickle. Both lists must match exactly.
  task test_timing_safe();
    longint heavy       [$];
    longint light       [$];
    longint expected    [$];
    int     points = 10;
    env.cfg.prac_cfg.prac_en      = 1;
    env.cfg.prac_cfg.ts_en        = 1;
    env.cfg.prac_cfg.rfm_count    = 1;
    env.cfg.prac_cfg.ts_period    = 16'(env.cfg.tim.t_refi / 8);
    env.cfg.prac_cfg.ts_lead      = 12'(env.cfg.prac_cfg.ts_period / 8);
    env.cfg.prac_cfg.ts_ref_every = 1;
    env.cfg.random_alert          = 0;
    env.cfg.alert_threshold       = 0;
    timing_safe_run(1, points, heavy);
    env.start_reset(4);
    wait_cycles(2);
    wait_reset_release();
    foreach (env.phys[sc]) env.phys[sc].clear_figures();
    timing_safe_run(0, points, light);
    tmc_tb_log::info($sformatf(
                     "timing-safe: %0d RFMab and REF under heavy traffic, %0d under light",
                     heavy.size(),
                     light.size()
                     ));
    if (heavy.size() < points)
      tmc_tb_log::fail($sformatf("only %0d cadence commands in %0d points", heavy.size(), points));
    if (heavy.size() != light.size())
      tmc_tb_log::fail(
        $sformatf(
        "%0d cadence commands under heavy traffic, %0d under light", heavy.size(), light.size()));
    foreach (heavy[i])
      if (heavy[i] != light[i])
        tmc_tb_log::fail($sformatf(
                         "cadence command %0d at CK %0d under heavy traffic, %0d under light",
                         i,
                         heavy[i],
                         light[i]
                         ));
    cadence_expected(points, expected);
    if (expected.size() != heavy.size())
      tmc_tb_log::fail(
        $sformatf("%0d cadence commands, the specification gives %0d", heavy.size(), expected.size()
        ));
    foreach (expected[i])
      if (expected[i] != heavy[i])
        tmc_tb_log::fail(
          $sformatf(
          "cadence command %0d at %0h, the specification gives %0h", i, heavy[i], expected[i]));
    $display("METRIC timing_safe_commands_%s %0d mismatches 0", speed(), heavy.size());
  endtask

  // Cadence point k is at cycle P = E + k * period + 2 with E the cycle after the PRAC_CTRL
  // write. Its RFMab j to rank r is at 8 * (P + j * G + r), and its REFab at 8 * (P + N * G + r),
  // with G = max(ceil(tRFM / 8), 3). Same encoding as the measured lists.
  function void cadence_expected(int points, ref longint times[$]);
    tmc_prac_cfg_t prac = env.cfg.prac_cfg;
    int            count = env.cfg.rfm_needed();
    int            gap = (env.cfg.tim.t_rfm + 7) / 8 > 3 ? (env.cfg.tim.t_rfm + 7) / 8 : 3;
    int            every = prac.ts_ref_every == 0 ? 1 : int'(prac.ts_ref_every);
    longint        window = 8 * longint'(points) * prac.ts_period;
    times.delete();
    for (int k = 1; k <= points; k++) begin
      longint point = 1 + longint'(k) * prac.ts_period + 2;
      for (int sc = 0; sc < NUM_SC; sc++)
      for (int r = 0; r < env.cfg.ranks; r++) begin
        for (int j = 0; j < count; j++)
        if (8 * (point + j * gap + r) < window)
          times.push_back(longint'(sc) << 40 | 8 * (point + j * gap + r));
        if (k % every == 0 && 8 * (point + count * gap + r) < window)
          times.push_back(longint'(sc) << 40 | longint'(1) << 39 | 8 * (point + count * gap + r));
      end
    end
    times.sort();
  endfunction

  // Every RFMab and REF of both subchannels, as {subchannel, CK from the mode entry}.
  task timing_safe_run(bit heavy, int points, ref longint times[$]);
    longint origin;
    longint window;
    wait_reset_release();
    program_registers();
    origin = 8 * prac_written;
    window = 8 * longint'(points) * env.cfg.prac_cfg.ts_period;
    if (heavy) begin
      backpressure(100, 100);
      random_traffic(points * 60, 66, 0, 0);
    end else begin
      for (int i = 0; i < points * 4; i++)
      send(i % NUM_PORTS, make(0, i % NUM_PORTS, random_line() << 6, 1, 5, AXI_BURST_INCR));
    end
    while (8 * env.cycle < origin + window + 8) begin
      @(env.tick);
      if (!heavy && env.cycle % 200 == 0)
        send(0, make(0, 0, random_line() << 6, 1, 5, AXI_BURST_INCR));
    end
    times.delete();
    foreach (env.phys[sc]) begin
      foreach (env.phys[sc].rfm_times[i])
      if (env.phys[sc].rfm_times[i] >= origin && env.phys[sc].rfm_times[i] < origin + window)
        times.push_back(longint'(sc) << 40 | (env.phys[sc].rfm_times[i] - origin));
      foreach (env.phys[sc].ref_times[i])
      if (env.phys[sc].ref_times[i] >= origin && env.phys[sc].ref_times[i] < origin + window)
        times.push_back(
          longint'(sc) << 40 | longint'(1) << 39 | (env.phys[sc].ref_times[i] - origin));
    end
    times.sort();
    wait_idle();
  endtask

  // Port 0 alternates two rows of one bank so that every read is an ACT and the device
  // alerts often. The other ports' throughput is measured with throttling off and then on.
  // With throttling on, the port's ACTs are counted in every interval that is throttled.
  task test_throttle();
    longint           hammer        [2];
    longint           phase = 30000;
    longint           others        [2];
    longint           alerts        [2];
    longint           status_at     [$];
    bit               status_on     [$];
    longint           stop;
    bit        [31:0] status;
    dram_loc_t        target;
    prac_on(1);
    env.cfg.random_alert          = 0;
    env.cfg.alert_threshold       = 8;
    env.cfg.prac_cfg.thr_interval = 20'd4000;
    env.cfg.prac_cfg.thr_alerts   = 8'd1;
    env.cfg.prac_cfg.thr_budget   = 12'd8;
    hammer_pair(hammer);
    target = env.cfg.decode(hammer[0]);
    wait_reset_release();
    program_registers();
    backpressure(100, 100);
    env.masters[0].max_reads = 1;
    for (int i = 0; i < 4000; i++)
      send(0, make(0, 0, hammer[i%2] << 6, 1, 5, AXI_BURST_INCR, 0, 0));
    for (int n = 0; n < 2; n++) begin
      longint start_lines = 0;
      longint start_alerts = env.phys[0].alerts_seen + env.phys[1].alerts_seen;
      if (n == 1) begin
        env.cfg.prac_cfg.thr_en = 1;
        write_prac_ctrl();
        foreach (env.phys[sc]) env.phys[sc].act_log_on = 1;
        alert_edges.delete();
        forcing = 1;
        fork
          watch_alerts(target.sc);
        join_none
      end
      for (int p = 1; p < NUM_PORTS; p++) start_lines += env.scoreboard.lines_by_port[p];
      for (int p = 1; p < NUM_PORTS; p++)
      for (int i = 0; i < 900; i++) send(p, make(0, p, random_line() << 6, 1, 5, AXI_BURST_INCR));
      for (longint c = 0; c < phase; c += 500) begin
        wait_cycles(500);
        if (n == 1) begin
          apb_read(PRAC_STATUS_OFFSET, status);
          status_at.push_back(env.cycle);
          status_on.push_back(status[PRAC_STATUS_THROTTLED_LSB+target.sc]);
        end
      end
      if (n == 1) begin
        stop    = env.cycle;
        forcing = 0;
        foreach (env.phys[sc]) env.phys[sc].act_log_on = 0;
      end
      others[n] = -start_lines;
      for (int p = 1; p < NUM_PORTS; p++) others[n] += env.scoreboard.lines_by_port[p];
      alerts[n] = env.phys[0].alerts_seen + env.phys[1].alerts_seen - start_alerts;
      for (int p = 1; p < NUM_PORTS; p++) env.masters[p].read_queue.delete();
      wait_idle_ports(1);
    end
    foreach (env.masters[p]) env.masters[p].read_queue.delete();
    $display("METRIC throttle_others_off %0.3f lines_per_cycle alerts %0d",
             real'(others[0]) / phase, alerts[0]);
    $display("METRIC throttle_others_on %0.3f lines_per_cycle alerts %0d",
             real'(others[1]) / phase, alerts[1]);
    if (alerts[0] == 0) tmc_tb_log::fail("the hammering port raised no Alert");
    check_budget(target.sc, hammer, stop, status_at, status_on);
  endtask

  // Port 0 hammers as in the throttle test while the scrubber reads with a closed page, so that
  // every scrub read opens a row, and no other port sends anything. Scrub ACTs must neither
  // spend port 0's budget nor wait for it: in every throttled interval port 0 makes exactly its
  // budget of ACTs, and scrub ACTs go on after port 0 has been stopped.
  task test_throttle_scrub();
    longint    hammer       [2];
    longint    status_at    [$];
    bit        status_on    [$];
    longint    stop;
    bit [31:0] status;
    dram_loc_t target;
    longint    origin;
    longint    interval;
    int        count;
    int        full = 0;
    int        scrub_after = 0;
    int        scrub_total = 0;
    prac_on(1);
    env.cfg.random_alert          = 0;
    env.cfg.alert_threshold       = 8;
    env.cfg.page_policy           = PAGE_CLOSED;
    env.cfg.prac_cfg.thr_interval = 20'd4000;
    env.cfg.prac_cfg.thr_alerts   = 8'd1;
    env.cfg.prac_cfg.thr_budget   = 12'd8;
    hammer_pair(hammer);
    target = env.cfg.decode(hammer[0]);
    env.cfg.ras_cfg.scrub_en       = 1;
    env.cfg.ras_cfg.scrub_start    = '0;
    env.cfg.ras_cfg.scrub_end      = LINE_ADDR_W'(65535);
    env.cfg.ras_cfg.scrub_interval = 24'd4;
    wait_reset_release();
    program_registers();
    write_ras();
    backpressure(100, 100);
    env.masters[0].max_reads = 1;
    for (int i = 0; i < 6000; i++)
      send(0, make(0, 0, hammer[i%2] << 6, 1, 5, AXI_BURST_INCR, 0, 0));
    wait_cycles(2000);

    env.cfg.prac_cfg.thr_en = 1;
    write_prac_ctrl();
    foreach (env.phys[sc]) env.phys[sc].act_log_on = 1;
    alert_edges.delete();
    forcing = 1;
    fork
      watch_alerts(target.sc);
    join_none
    for (int c = 0; c < 40000; c += 500) begin
      wait_cycles(500);
      apb_read(PRAC_STATUS_OFFSET, status);
      status_at.push_back(env.cycle);
      status_on.push_back(status[PRAC_STATUS_THROTTLED_LSB+target.sc]);
    end
    stop    = env.cycle;
    forcing = 0;
    foreach (env.phys[sc]) env.phys[sc].act_log_on = 0;
    env.cfg.ras_cfg.scrub_en = 0;
    write_ras();

    // port 0 never goes past its budget, with the same interval rules as the throttle test
    check_budget(target.sc, hammer, stop, status_at, status_on);

    // Intervals that are throttled for certain: port 0 reaches its budget exactly, and a scrub
    // ACT follows its last ACT
    origin   = prac_written + 2;
    interval = longint'(env.cfg.prac_cfg.thr_interval);
    count    = int'((stop - origin) / interval);
    for (int k = 1; k < count; k++) begin
      int     alerts_before = 0;
      bit     near = 0;
      int     acts = 0;
      longint last_act = -1;
      foreach (alert_edges[i]) begin
        longint offset = alert_edges[i] - origin;
        if (offset >= (k - 1) * interval && offset < k * interval) alerts_before++;
        if (offset >= (k - 2) * interval - 2 && offset < (k + 1) * interval + 2 &&
            (offset % interval < 2 || offset % interval >= interval - 2))
          near = 1;
      end
      if (near || alerts_before <= int'(env.cfg.prac_cfg.thr_alerts)) continue;
      foreach (env.phys[target.sc].act_log[i]) begin
        longint offset = env.phys[target.sc].act_log[i] / 8 - origin;
        if (offset < k * interval || offset >= (k + 1) * interval) continue;
        if (is_hammer_row(env.phys[target.sc].act_log_row[i], hammer)) begin
          acts++;
          last_act = offset;
        end
      end
      foreach (env.phys[target.sc].act_log[i]) begin
        longint offset = env.phys[target.sc].act_log[i] / 8 - origin;
        if (offset < k * interval || offset >= (k + 1) * interval ||
            is_hammer_row(env.phys[target.sc].act_log_row[i], hammer))
          continue;
        scrub_total++;
        if (last_act >= 0 && offset > last_act + 8) scrub_after++;
      end
      full++;
      if (acts != int'(env.cfg.prac_cfg.thr_budget))
        tmc_tb_log::fail($sformatf(
                         "port 0 made %0d ACTs in throttled interval %0d beside scrub ACTs, budget %0d",
                         acts, k, env.cfg.prac_cfg.thr_budget));
    end
    $display("METRIC throttle_scrub_intervals %0d scrub_acts %0d scrub_acts_after_budget %0d",
             full, scrub_total, scrub_after);
    if (full == 0) tmc_tb_log::fail("no interval was throttled for certain");
    if (scrub_after == 0) tmc_tb_log::fail("no scrub ACT after port 0 had spent its budget");
    env.masters[0].read_queue.delete();
  endtask

  // Alert edges on the pin of one subchannel, by the cycle they are driven in
  task watch_alerts(int sc);
    longint seen = env.phys[sc].alerts_seen;
    while (forcing) begin
      @(env.tick);
      if (env.phys[sc].alerts_seen != seen) alert_edges.push_back(env.cycle + 1);
      seen = env.phys[sc].alerts_seen;
    end
  endtask

  // Intervals start in the cycle after the first cycle in which PRAC_CTRL holds thr_en, and
  // interval k is throttled when interval k - 1 had more than THR_ALERTS Alerts. An Alert
  // within two cycles of a boundary leaves the next interval open to either reading, and then
  // the PRAC_STATUS reads of that interval decide. Every other status read, taken clear of the
  // boundaries, must agree with the Alert count. The port may make exactly THR_BUDGET ACTs in
  // a throttled interval.
  function void check_budget(int sc, longint hammer[2], longint stop, longint status_at[$],
                             bit status_on[$]);
    int     alerts_in                                          [];
    bit     near_start                                         [];
    bit     near_end                                           [];
    int     acts                                               [];
    longint first_act                                          [];
    longint last_act                                           [];
    bit     read_on                                            [];
    bit     read_off                                           [];
    longint origin = prac_written + 2;
    longint interval = longint'(env.cfg.prac_cfg.thr_interval);
    int     count = int'((stop - origin) / interval);
    int     throttled = 0;
    int     worst = 0;
    alerts_in  = new[count];
    near_start = new[count];
    near_end   = new[count];
    acts       = new[count];
    first_act  = new[count];
    last_act   = new[count];
    read_on    = new[count];
    read_off   = new[count];

    // Alerts and ACTs per interval
    foreach (alert_edges[i]) begin
      longint offset = alert_edges[i] - origin;
      int     k = int'(offset / interval);
      if (offset < 0 || k >= count) continue;
      alerts_in[k]++;
      if (offset % interval < 2) near_start[k] = 1;
      if (offset % interval >= interval - 2) near_end[k] = 1;
    end
    foreach (env.phys[sc].act_log[i]) begin
      longint offset = env.phys[sc].act_log[i] / 8 - origin;
      int     k = int'(offset / interval);
      if (offset < 0 || k >= count || !is_hammer_row(env.phys[sc].act_log_row[i], hammer)) continue;
      if (acts[k] == 0) first_act[k] = offset % interval;
      last_act[k] = offset % interval;
      acts[k]++;
    end

    // status reads, sampled one cycle before they complete
    foreach (status_at[i]) begin
      longint offset = status_at[i] - 1 - origin;
      int     k = int'(offset / interval);
      if (offset < 0 || k >= count || offset % interval < 8 || offset % interval >= interval - 8)
        continue;
      if (status_on[i]) read_on[k] = 1;
      else read_off[k] = 1;
    end

    for (int k = 0; k < count; k++) begin
      bit expected = k > 0 && alerts_in[k-1] > int'(env.cfg.prac_cfg.thr_alerts);
      bit unsure = k > 0 && (near_start[k-1] || near_end[k-1] || near_start[k] ||
                             (k > 1 && near_end[k-2]));
      bit on = unsure ? read_on[k] : expected;
      tmc_tb_log::info($sformatf(
                       "interval %0d: %0d Alerts, %0d ACTs of the port from cycle %0d to %0d, throttled %0d%s",
                       k,
                       alerts_in[k],
                       acts[k],
                       first_act[k],
                       last_act[k],
                       on,
                       unsure ? " as PRAC_STATUS reads" : ""
                       ));
      if (!unsure && (expected ? read_off[k] : read_on[k]))
        tmc_tb_log::fail(
          $sformatf(
          "PRAC_STATUS reads throttled %0d in interval %0d, expected %0d", !expected, k, expected));
      if (!on) continue;
      throttled++;
      if (acts[k] > worst) worst = acts[k];
      if (acts[k] > int'(env.cfg.prac_cfg.thr_budget))
        tmc_tb_log::fail($sformatf(
                         "hammering port made %0d ACTs in throttled interval %0d, budget %0d",
                         acts[k],
                         k,
                         env.cfg.prac_cfg.thr_budget
                         ));
    end
    $display(
      "METRIC throttle_hammer_acts_per_interval %0d budget %0d throttled_intervals %0d of %0d",
      worst, env.cfg.prac_cfg.thr_budget, throttled, count);
    if (throttled == 0) tmc_tb_log::fail("throttling never engaged");
  endfunction

  // two lines in different rows of one bank
  function void hammer_pair(ref longint lines[2]);
    dram_loc_t first;
    lines[0] = random_line();
    first    = env.cfg.decode(lines[0]);
    forever begin
      dram_loc_t other;
      lines[1] = random_line();
      other    = env.cfg.decode(lines[1]);
      if (other.sc == first.sc && other.addr.rank == first.addr.rank &&
          other.addr.bg == first.addr.bg && other.addr.ba == first.addr.ba &&
          other.addr.row != first.addr.row)
        break;
    end
  endfunction

  function bit is_hammer_row(dram_key_t key, longint lines[2]);
    foreach (lines[i]) begin
      dram_loc_t  loc = env.cfg.decode(lines[i]);
      tmc_daddr_t addr = loc.addr;
      addr.col = '0;
      if (key == tmc_tb_config::key_of(addr)) return 1;
    end
    return 0;
  endfunction

  // wait until every port but the hammering ones has drained
  task wait_idle_ports(int first);
    longint start = env.cycle;
    for (int p = first; p < NUM_PORTS; p++)
      while (env.masters[p].pending() > 0) begin
        @(env.tick);
        if (env.cycle - start > 200000) tmc_tb_log::fail("ports did not drain");
      end
  endtask

  // RAA mode with PRAC off on a small hot set: RFMab from the rolling counts and no bank
  // above the maximum threshold
  task test_raa_mode();
    longint rfms = 0;
    int     worst = 0;
    env.cfg.prac_cfg.raa_en      = 1;
    env.cfg.prac_cfg.raa_imt     = 11'd16;
    env.cfg.prac_cfg.raa_mmt     = 11'd24;
    env.cfg.prac_cfg.raa_rfm_dec = 11'd16;
    env.cfg.prac_cfg.raa_ref_dec = 11'd8;
    env.cfg.page_policy          = PAGE_CLOSED;
    if (pool.size() == 0) void'(pool_line());
    wait_reset_release();
    program_registers();
    backpressure(100, 100);
    for (int n = 0; n < 300; n++)
      for (int p = 0; p < NUM_PORTS; p++)
        send(p, make(
             $urandom_range(0, 2) == 0, p, pool[$urandom_range(0, 7)] << 6, 1, 5, AXI_BURST_INCR));
    wait_idle();
    foreach (env.phys[sc])
      foreach (env.phys[sc].devices[r]) begin
        rfms += env.phys[sc].devices[r].rfms;
        if (env.phys[sc].devices[r].raa_worst > worst) worst = env.phys[sc].devices[r].raa_worst;
      end
    $display("METRIC raa_worst_count_%s %0d bound %0d rfm %0d", speed(), worst,
             env.cfg.prac_cfg.raa_mmt, rfms);
    require_case("RFMab from the rolling counts", rfms);
  endtask

  // REF count over equal windows with the temperature flag low and then high
  task test_temp_double();
    longint refs                                           [2];
    longint window = 16 * longint'(env.cfg.tim.t_refi) / 8;
    int     per_round;
    longint slack;
    env.cfg.ref_cfg.pullin_max = 0;
    wait_reset_release();
    program_registers();
    for (int n = 0; n < 2; n++) begin
      longint earlier = 0;
      foreach (env.cfg.temp_high[sc]) env.cfg.temp_high[sc] = n == 1;
      wait_cycles(int'(env.cfg.tim.t_refi / 8));
      foreach (env.phys[sc]) earlier += env.phys[sc].ref_times.size();
      for (longint c = 0; c < window; c += 100) begin
        wait_cycles(100);
        if (c % 400 == 0)
          send(int'(c / 100) % NUM_PORTS, make(
               1, int'(c / 100) % NUM_PORTS, random_line() << 6, 1, 5, AXI_BURST_INCR));
      end
      refs[n] = -earlier;
      foreach (env.phys[sc]) refs[n] += env.phys[sc].ref_times.size();
    end
    foreach (env.cfg.temp_high[sc]) env.cfg.temp_high[sc] = 0;
    $display("METRIC refresh_rate_hot_over_cold %0.2f refs_cold %0d refs_hot %0d",
             real'(refs[1]) / (refs[0] > 0 ? refs[0] : 1), refs[0], refs[1]);
    // A same-bank round takes one REFsb per bank index. The slack is a signed int, because an
    // unsigned field in the comparison would turn any shortfall into a failure.
    per_round = !env.cfg.ref_cfg.same_bank ? 1 : env.cfg.banks == 32 ? 4 : 2;
    slack = 2 * (int'(env.cfg.ref_cfg.postpone_max) + 2) * per_round;
    if (refs[1] - 2 * refs[0] > slack || 2 * refs[0] - refs[1] > slack)
      tmc_tb_log::fail($sformatf("%0d REF with the flag low and %0d with it high", refs[0], refs[1]
                       ));
    report_refresh({"temp_", speed()});
  endtask

  // With nothing to do, every rank is refreshed ahead down to the pull-in limit.
  task test_pullin_idle();
    env.cfg.ref_cfg.pullin_max = 3;
    wait_reset_release();
    program_registers();
    wait_cycles(3 * int'(env.cfg.tim.t_refi / 8));
    foreach (env.phys[sc])
      for (int r = 0; r < env.cfg.ranks; r++)
        if (env.phys[sc].devices[r].lowest_debt > -int'(env.cfg.ref_cfg.pullin_max))
          tmc_tb_log::fail($sformatf(
                           "rank %0d of subchannel %0d pulled in only to %0d, limit %0d",
                           r,
                           sc,
                           env.phys[sc].devices[r].lowest_debt,
                           env.cfg.ref_cfg.pullin_max
                           ));
    report_refresh({"pullin_", speed()});
    send(0, make(1, 0, 64, 1, 5, AXI_BURST_INCR));
    wait_idle();
    send(1, make(0, 1, 64, 1, 5, AXI_BURST_INCR));
  endtask

  // a line of the given rank whose bank group lies in [group_low, group_high], in row 0 if asked
  function longint line_in(int rank, int group_low, int group_high, bit row_zero);
    longint    line;
    dram_loc_t loc;
    do begin
      line = row_zero ? longint'($urandom_range(0, 8191)) : random_line();
      loc  = env.cfg.decode(line);
    end while (int'(loc.addr.rank) != rank || int'(loc.addr.bg) < group_low ||
               int'(loc.addr.bg) > group_high || (row_zero && loc.addr.row != 0) ||
               (!row_zero && loc.addr.row == 0));
    return line;
  endfunction

  // Port 3 has spent its ACT budget under Alert-rate throttling and keeps the write queue above
  // the high watermark with writes to bank groups 0 to 3, whose rows it cannot open. Ports 0
  // to 2 read row 0 of bank groups 4 to 7, four reads outstanding each. By the batch rules of
  // the Interface document (Scheduling), a read waits for at most one write batch, which ends
  // after BATCH.max WR or once its queue has offered nothing for 16 cycles, then for the
  // turnaround, the twelve reads ahead of it, one REFab with its drain and its own latency.
  // The age cap is set far above that bound, so a read held until its age cap fails.
  task test_batch_throttled();
    tmc_tb_config  cfg = env.cfg;
    tmc_timing_t   tim = cfg.tim;
    tmc_tb_axi_txn reads    [$];
    tmc_tb_axi_txn writes   [$];
    longint        worst = 0;
    longint        backlog = 0;
    int            throttled = 0;
    longint        write_batch;
    longint        turnaround;
    longint        reads_ahead;
    longint        refresh;
    longint        latency;
    longint        bound;
    bit     [31:0] status;
    cfg.random_alert           = 3000;
    cfg.alert_threshold        = 0;
    cfg.age_cap                = 8000;
    cfg.idle_timer             = 4000;
    cfg.prac_cfg.thr_interval  = 20'd2000;
    cfg.prac_cfg.thr_alerts    = 8'd0;
    cfg.prac_cfg.thr_budget    = 12'd32;
    write_batch = (cfg.max_batch * longint'(max4(8, tim.t_rrd_s, (tim.t_faw + 3) / 4, tim.t_ccd_s))
                   + 7) / 8 + (tim.t_rp + tim.t_rcd + 7) / 8 + 16;
    turnaround  = (tim.cwl + 8 + tim.t_wtr_l + 7) / 8;
    reads_ahead = (12 * longint'(max4(8, tim.t_ccd_l, 0, 0)) + 7) / 8 + (tim.t_rp + tim.t_rcd + 7) / 8;
    refresh     = (tim.t_rfc + tim.t_rtp + tim.t_rp + 7) / 8;
    latency     = (tim.cl + cfg.phy_rd_lat + 8 + 7) / 8 + 10;
    bound       = write_batch + turnaround + reads_ahead + refresh + latency;
    if (bound >= cfg.age_cap) tmc_tb_log::fail("batch_throttled: age cap not above the bound");
    wait_reset_release();
    program_registers();
    cfg.prac_cfg.thr_en = 1;
    write_prac_ctrl();
    backpressure(100, 100);
    for (int p = 0; p < 3; p++) env.masters[p].max_reads = 4;

    // port 3 floods once throttling is on, and the readers follow once a queue is full
    do begin
      wait_cycles(100);
      apb_read(PRAC_STATUS_OFFSET, status);
      if (env.cycle > 40000) tmc_tb_log::fail("batch_throttled: throttling never engaged");
    end while (status[PRAC_STATUS_THROTTLED_LSB+:2] != 2'b11);
    for (int i = 0; i < 400; i++) begin
      tmc_tb_axi_txn txn = make(1, 3, line_in(0, 0, 3, 0) << 6, 1, 5, AXI_BURST_INCR);
      writes.push_back(txn);
      send(3, txn);
    end
    while (backlog < cfg.wq_hwm) begin
      wait_cycles(20);
      backlog = write_backlog(writes);
      if (env.cycle > 80000) tmc_tb_log::fail("batch_throttled: the write queues never filled");
    end
    for (int i = 0; i < 150; i++)
      for (int p = 0; p < 3; p++) begin
        tmc_tb_axi_txn txn = make(0, p, line_in(0, 4, 7, 1) << 6, 1, 5, AXI_BURST_INCR);
        reads.push_back(txn);
        send(p, txn);
      end

    // throttle and write backlog, sampled while the reads run
    while (env.pending() > 0) begin
      longint now;
      wait_cycles(250);
      apb_read(PRAC_STATUS_OFFSET, status);
      if (status[PRAC_STATUS_THROTTLED_LSB+:2] != 0) throttled++;
      now = write_backlog(writes);
      if (now > backlog) backlog = now;
    end
    foreach (reads[i]) if (reads[i].t_done - reads[i].t_start > worst) worst = reads[i].t_done - reads[i].t_start;
    $display("METRIC batch_throttled_read_latency_%s %0d bound %0d age_cap %0d backlog %0d throttled_samples %0d",
             speed(), worst, bound, cfg.age_cap, backlog, throttled);
    require_case("samples with throttling on", throttled);
    if (backlog < cfg.wq_hwm)
      tmc_tb_log::fail($sformatf("write backlog reached only %0d, high watermark %0d", backlog, cfg.wq_hwm));
    if (worst > bound)
      tmc_tb_log::fail($sformatf("read latency %0d cycles beside throttled writes, bound %0d", worst, bound));
  endtask

  // writes answered but not yet issued, on the fuller subchannel
  function longint write_backlog(tmc_tb_axi_txn writes[$]);
    longint queued [NUM_SC];
    longint result = 0;
    foreach (queued[sc]) queued[sc] = 0;
    foreach (writes[i]) if (writes[i].t_done >= 0) queued[env.cfg.decode(writes[i].addr >> 6).sc]++;
    foreach (queued[sc]) begin
      if (env.phys[sc].command_count.exists(CMD_WR)) queued[sc] -= env.phys[sc].command_count[CMD_WR];
      if (env.phys[sc].command_count.exists(CMD_WRA))
        queued[sc] -= env.phys[sc].command_count[CMD_WRA];
      if (queued[sc] > result) result = queued[sc];
    end
    return result;
  endfunction

  // WR and WRA on one subchannel so far
  function longint write_commands(int sc);
    longint result = 0;
    if (env.phys[sc].command_count.exists(CMD_WR)) result += env.phys[sc].command_count[CMD_WR];
    if (env.phys[sc].command_count.exists(CMD_WRA)) result += env.phys[sc].command_count[CMD_WRA];
    return result;
  endfunction

  function int max4(int a, int b, int c, int d);
    int result = a;
    if (b > result) result = b;
    if (c > result) result = c;
    if (d > result) result = d;
    return result;
  endfunction

  // Reads to rank 1 over random rows and writes to row 0 of rank 0, with RAA mode, so that RFMab
  // come mostly to rank 1. Whenever rank 1 is inside tRFC or tRFM while more than the low
  // watermark of writes to rank 0 are queued on that subchannel and rank 0 is not busy itself, a
  // WR to rank 0 must issue before rank 1's busy time ends.
  //
  // Writes spread over every bank group drain as fast as port 3 sends them, so the queue would
  // seldom stand above the low watermark when rank 1 goes busy. The writes therefore go to bank
  // group 0 only, which tCCD_L_WR holds below port 3's rate, and each subchannel is topped up
  // to halfway between the watermarks while reads are outstanding. A line is written again only
  // after every other line of its subchannel, so no write merges and the WR count follows the
  // queue.
  task test_batch_refresh();
    tmc_tb_config  cfg = env.cfg;
    tmc_tb_axi_txn writes   [$];
    longint        lines    [NUM_SC][$];
    longint        sent     [NUM_SC];
    int            next     [NUM_SC];
    int            target;
    int            windows = 0;
    int            seen = 0;
    longint        slowest = 0;
    if (cfg.ranks != 2) tmc_tb_log::fail("batch_refresh needs two ranks");
    cfg.prac_cfg.raa_en      = 1;
    cfg.prac_cfg.raa_imt     = 11'd24;
    cfg.prac_cfg.raa_mmt     = 11'd48;
    cfg.prac_cfg.raa_rfm_dec = 11'd24;
    cfg.prac_cfg.raa_ref_dec = 11'd8;
    target = (cfg.wq_lwm + cfg.wq_hwm) / 2;
    if (target <= cfg.wq_lwm) tmc_tb_log::fail("batch_refresh needs the watermarks apart");

    // write lines per subchannel, in a random order
    for (longint line = 0; line < 8192; line++) begin
      dram_loc_t loc = cfg.decode(line);
      if (loc.addr.rank == 0 && loc.addr.bg == 0 && loc.addr.row == 0)
        lines[int'(loc.sc)].push_back(line);
    end
    foreach (lines[sc]) begin
      if (lines[sc].size() < 4 * target)
        tmc_tb_log::fail($sformatf("subchannel %0d: %0d lines in row 0 of bank group 0", sc,
                                   lines[sc].size()));
      lines[sc].shuffle();
      sent[sc] = 0;
      next[sc] = 0;
    end

    wait_reset_release();
    program_registers();
    backpressure(100, 100);
    foreach (env.phys[sc]) env.phys[sc].command_log_on = 1;
    for (int i = 0; i < 2400; i++)
      for (int p = 0; p < 3; p++)
        send(p, make(0, p, line_in(1, 0, 7, 0) << 6, 1, 5, AXI_BURST_INCR));

    // writes topped up while the reads run
    while (env.masters[0].pending() + env.masters[1].pending() + env.masters[2].pending() > 0) begin
      foreach (lines[sc]) begin
        if (sent[sc] - write_commands(sc) < target) begin
          tmc_tb_axi_txn txn = make(1, 3, lines[sc][next[sc]] << 6, 1, 5, AXI_BURST_INCR);
          writes.push_back(txn);
          send(3, txn);
          sent[sc]++;
          next[sc] = (next[sc] + 1) % lines[sc].size();
        end
      end
      wait_cycles(1);
    end
    wait_idle();

    // Posted writes can still be queued once the ports are idle. The log stays open until
    // every write is on the PHY, so that no window runs past its end.
    foreach (sent[sc]) begin
      longint start = env.cycle;
      while (write_commands(sc) < sent[sc]) begin
        wait_cycles(1);
        if (env.cycle - start > 20000)
          tmc_tb_log::fail($sformatf("subchannel %0d: %0d of %0d writes on the PHY, waited %0d",
                                     sc, write_commands(sc), sent[sc], env.cycle - start));
      end
    end
    foreach (env.phys[sc]) env.phys[sc].command_log_on = 0;

    foreach (env.phys[sc]) begin
      tmc_tb_phy_model phy = env.phys[sc];
      foreach (phy.command_log[i]) begin
        tmc_phy_cmd_t cmd = phy.command_log[i];
        tmc_cmd_e     kind = cmd.cmd;
        longint       t = phy.command_log_ck[i];
        longint       busy_end;
        longint       queued = 0;
        longint       first_write = -1;
        bit           rank0_busy = 0;
        if (cmd.rank != 1 || !(cmd.cmd inside {CMD_REFAB, CMD_RFMAB})) continue;
        busy_end = t + (cmd.cmd == CMD_REFAB ? cfg.tim.t_rfc : cfg.tim.t_rfm);
        foreach (writes[j])
          if (writes[j].t_done >= 0 && 8 * writes[j].t_done <= t &&
              env.cfg.decode(writes[j].addr >> 6).sc == sc)
            queued++;
        foreach (phy.command_log[j]) begin
          tmc_phy_cmd_t other = phy.command_log[j];
          longint       when = phy.command_log_ck[j];
          if (other.rank != 0) continue;
          if (other.cmd inside {CMD_WR, CMD_WRA} && when < t) queued--;
          if (other.cmd inside {CMD_WR, CMD_WRA} && when >= t && when < busy_end && first_write < 0)
            first_write = when;
          if (other.cmd inside {CMD_REFAB, CMD_RFMAB, CMD_REFSB, CMD_PDE, CMD_SRE} &&
              when > t - longint'(cfg.tim.t_rfc) && when < busy_end)
            rank0_busy = 1;
        end
        seen++;
        if (rank0_busy || queued <= cfg.wq_lwm) continue;
        windows++;
        if (first_write < 0)
          tmc_tb_log::fail($sformatf(
                           "subchannel %0d: %s to rank 1 at CK %0d, %0d writes to rank 0 queued and no WR to rank 0 before CK %0d",
                           sc, kind.name(), t, queued, busy_end));
        if (first_write - t > slowest) slowest = first_write - t;
      end
    end
    $display("METRIC batch_refresh_first_write_ck_%s %0d windows %0d of %0d", speed(), slowest,
             windows, seen);
    require_case("rank 1 busy with writes to rank 0 queued above the low watermark", windows);
  endtask
endclass
