// Top-level tests of the ABO window of repeated Alerts, the timing-safe window and the port budget
class tmc_tb_window_test extends tmc_tb_rules_test;

  bit busy;

  function new(tmc_tb_env env);
    super.new(env);
  endfunction

  virtual task dispatch(string test, output bit known);
    known = 1;
    case (test)
      "second_alert_window":     test_second_alert_window();
      "third_alert_hold":        test_third_alert_hold();
      "ts_ref_after_obligation": test_ts_ref_after_obligation();
      "ts_ctrl_rewrite_off":     test_ts_ctrl_rewrite(0);
      "ts_ctrl_rewrite_count":   test_ts_ctrl_rewrite(1);
      "ts_power_window":         test_ts_power_window();
      "ts_program_window":       test_ts_program_window();
      "ts_speed_window":         test_ts_speed_window();
      "throttle_budget_zero":    test_throttle_budget_zero();
      default:                   super.dispatch(test, known);
    endcase
  endtask

  // An Alert pulse of two cycles from the next cycle on. Two calls five cycles apart give two
  // edges five cycles apart.
  function void alert_edge(int sc);
    env.phys[sc].random_alert_until = env.cycle + 3;
  endfunction

  // at least 64 bursts queued while busy is set
  task keep_busy(bit narrow);
    while (busy) begin
      if (env.pending() < 64) random_traffic(8, 70, narrow, 0);
      wait_cycles(16);
    end
  endtask

  function longint cadence_point(int k);
    return env.phys[0].cadence_entry + longint'(k) * env.cfg.prac_cfg.ts_period + 2;
  endfunction

  task wait_until(longint cycle);
    while (env.cycle < cycle) @(env.tick);
  endtask

  // PRAC settings of a run, before program_registers writes them
  function void prac_settings(bit prac, int count, int limit);
    env.cfg.prac_cfg.prac_en   = prac;
    env.cfg.prac_cfg.rfm_count = 3'(count);
    env.cfg.prac_cfg.act_limit = 2'(limit);
    env.cfg.random_alert       = 0;
    env.cfg.alert_threshold    = 0;
  endfunction

  function void cadence_settings(int period, int lead, int every);
    env.cfg.prac_cfg.ts_en        = 1;
    env.cfg.prac_cfg.ts_period    = 16'(period);
    env.cfg.prac_cfg.ts_lead      = 12'(lead);
    env.cfg.prac_cfg.ts_ref_every = 4'(every);
  endfunction

  function longint total_points();
    longint total = 0;
    foreach (env.phys[sc]) total += env.phys[sc].cadence_points;
    return total;
  endfunction

  // A second Alert 5 to 40 cycles after the first, before the first RFMab, with rows opening
  // all the time. Each Alert keeps its own ACT count and deadline.
  task test_second_alert_window();
    int pairs = 0;
    prac_settings(1, 1, 1);
    wait_reset_release();
    program_registers();
    backpressure(100, 100);
    random_traffic(400, 66, 0, 0);
    for (int n = 0; n < 24; n++) begin
      int sc = n % NUM_SC;
      int gap = n % 3 == 0 ? 5 : $urandom_range(5, 40);
      wait_cycles($urandom_range(300, 600));
      alert_edge(sc);
      wait_cycles(gap);
      if (env.phys[sc].obligation[0].open && !env.phys[sc].obligation[0].first_done) pairs++;
      alert_edge(sc);
      wait_cycles(4);
    end
    wait_idle();
    wait_obligations();
    require_case("second Alerts before the first RFMab", pairs);
    report_abo("second_alert_window");
  endtask

  // Alert, then a second Alert right after the rank's first RFMab, inside its tRFM, and a third
  // 15 cycles later. No ACT may reach the rank until four RFMab follow the last reload.
  task test_third_alert_hold();
    int reloads = 0;
    prac_settings(1, 4, 2);
    wait_reset_release();
    program_registers();
    backpressure(100, 100);
    random_traffic(400, 66, 0, 0);
    for (int n = 0; n < 16; n++) begin
      int              sc = n % NUM_SC;
      tmc_tb_phy_model phy = env.phys[sc];
      longint          start;
      wait_cycles($urandom_range(200, 500));
      alert_edge(sc);
      wait_cycles(6);
      start = env.cycle;
      while (!phy.obligation[0].first_done && env.cycle - start < 2000) @(env.tick);
      if (!phy.obligation[0].first_done) continue;
      alert_edge(sc);
      wait_cycles(15);
      if (phy.obligation[0].open && phy.obligation[0].first_done) reloads++;
      alert_edge(sc);
      start = env.cycle;
      while (phy.obligations_open() && env.cycle - start < 4000) @(env.tick);
    end
    wait_idle();
    wait_obligations();
    require_case("third Alerts inside a started sequence", reloads);
    report_abo("third_alert_hold");
  endtask

  // Period of one tREFI with a REFab at every point, PRAC-2, traffic with partial writes
  // throughout and an Alert 2 to 23 cycles before each point on one subchannel. Every point's REFab must issue, and a point that no
  // obligation reaches keeps its fixed times.
  task test_ts_ref_after_obligation();
    int points = 16;
    prac_settings(1, 2, 2);
    cadence_settings(780, 22, 1);
    wait_reset_release();
    program_registers();
    backpressure(100, 100);
    busy = 1;
    fork
      keep_busy(1);
    join_none
    for (int k = 1; k <= points; k++) begin
      int sc = $urandom_range(0, 1);
      wait_until(cadence_point(k) - $urandom_range(2, 23) - 1);
      alert_edge(sc);
    end
    busy = 0;
    wait_until(cadence_point(points + 1) + 200);
    wait_idle();
    wait_obligations();
    expect_points(2 * points);
    report_abo("ts_ref_after_obligation");
  endtask

  function void expect_points(longint least);
    longint moved = 0;
    foreach (env.phys[sc]) moved += env.phys[sc].cadence_points_moved;
    tmc_tb_log::info($sformatf("cadence points %0d, %0d with an obligation", total_points(), moved));
    if (total_points() < least)
      tmc_tb_log::fail($sformatf("only %0d cadence points, expected at least %0d", total_points(),
                                 least));
  endfunction

  // Fail unless a traffic command issued in cycles from to to while requests were waiting
  task expect_traffic(longint from, longint to, string what);
    bit waiting = 0;
    bit seen = 0;
    while (env.cycle <= to) begin
      @(env.tick);
      if (env.pending() > 0) waiting = 1;
      foreach (env.phys[sc]) if (env.phys[sc].last_traffic_cycle >= from) seen = 1;
    end
    if (waiting && !seen)
      tmc_tb_log::fail($sformatf("%s: no ACT, RD or WR in cycles %0d to %0d with requests waiting",
                                 what, from, to));
  endtask

  // PRAC_CTRL rewritten inside the sequence of a point with N = 4, in its third slot: either
  // ts_en cleared, or N = 1 with ts_en kept. The point keeps one REFab and its window closes on
  // time, and a new count applies from the next point.
  task test_ts_ctrl_rewrite(bit keep_mode);
    int     gap;
    longint point;
    longint close;
    prac_settings(0, 4, 0);
    cadence_settings(600, 22, 1);
    wait_reset_release();
    program_registers();
    gap = env.phys[0].cadence_gap();
    backpressure(100, 100);
    busy = 1;
    fork
      keep_busy(0);
    join_none
    for (int k = 1; k <= 3; k++) wait_until(cadence_point(k) + 1);
    point = cadence_point(4);
    wait_until(point + 2 * gap + 2);
    if (keep_mode) env.cfg.prac_cfg.rfm_count = 1;
    else begin
      env.cfg.prac_cfg.ts_en     = 0;
      env.cfg.prac_cfg.rfm_count = 1;
    end
    write_prac_ctrl();
    tmc_tb_log::info($sformatf("PRAC_CTRL rewritten in cycle %0d, point at %0d", prac_written,
                               point));
    close = point + 4 * gap + 2;
    expect_traffic(close + 1, close + env.cfg.tim.t_rfc / 8 + 60, "after the rewritten point");
    if (keep_mode) begin
      close = cadence_point(5) + gap + 2;
      wait_until(cadence_point(5) - 2);
      expect_traffic(close + 1, close + env.cfg.tim.t_rfc / 8 + 60, "after the next point");
      wait_until(cadence_point(8));
    end else wait_cycles(3000);
    busy = 0;
    wait_idle();
    expect_points(2 * (keep_mode ? 7 : 4));
  endtask

  // Two ranks with power-down after 6 idle cycles and almost no traffic, then self-refresh
  // requested at random times. No PDE or SRE may land inside a window.
  task test_ts_power_window();
    longint entries = 0;
    prac_settings(0, 2, 0);
    cadence_settings(260, 26, 3);
    env.cfg.seq_cfg.pd_en   = 1;
    env.cfg.seq_cfg.pd_idle = 16'd6;
    wait_reset_release();
    program_registers();
    for (int n = 0; n < 30; n++) begin
      send(n % NUM_PORTS, make(0, n % NUM_PORTS, random_line() << 6, 1, 5, AXI_BURST_INCR));
      wait_cycles($urandom_range(150, 400));
    end
    wait_idle();
    foreach (env.phys[sc])
    if (env.phys[sc].command_count.exists(CMD_PDE)) entries += env.phys[sc].command_count[CMD_PDE];
    require_case("power-down entries in timing-safe mode", entries);
    for (int n = 0; n < 3; n++) begin
      wait_cycles($urandom_range(0, 259));
      env.cfg.seq_cfg.sr_req = '1;
      write_power();
      wait_power(2, "self-refresh entry");
      wait_cycles(600);
      env.cfg.seq_cfg.sr_req = '0;
      write_power();
      wait_power(0, "self-refresh exit");
      wait_cycles(600);
    end
    expect_points(2 * 30);
  endtask

  // Cold restarts of the program MRW, WAIT 50, MRW at offsets across the period. The program
  // must keep out of the windows and the cadence keeps its times.
  task test_ts_program_window();
    tmc_seq_instr_t steps[$];
    prac_settings(0, 2, 0);
    cadence_settings(260, 26, 3);
    wait_reset_release();
    program_registers();
    steps.push_back(tmc_tb_config::instruction(SEQ_MRW, 8'd13, 8'h01));
    steps.push_back(tmc_tb_config::instruction(SEQ_WAIT, 8'd0, 8'd0, 50));
    steps.push_back(tmc_tb_config::instruction(SEQ_MRW, 8'd13, 8'h02));
    steps.push_back(tmc_tb_config::instruction(SEQ_END, 8'd0, 8'd0));
    foreach (steps[i]) steps[i].rank_mask &= env.cfg.ranks == 2 ? 2'b11 : 2'b01;
    env.cfg.cold_program = steps;
    for (int n = 0; n < 8; n++) begin
      send(0, make(0, 0, random_line() << 6, 1, 5, AXI_BURST_INCR));
      wait_cycles($urandom_range(100, 359));
      load_program(steps, 0);
      foreach (env.phys[sc]) env.phys[sc].expect_program(steps, 0, 1);
      apb_write(SEQ_CMD_OFFSET, 32'(1) << SEQ_CMD_COLD_START_LSB);
      wait_sequencer("cold restart");
    end
    wait_idle();
    expect_points(2 * 8);
  endtask

  // Speed changes in timing-safe mode at offsets across the period
  task test_ts_speed_window();
    tmc_timing_t first = env.cfg.tim;
    tmc_timing_t second = env.cfg.shadow_tim;
    if (first == second) tmc_tb_log::fail("ts_speed_window needs +shadow_timing with another bin");
    prac_settings(0, 2, 0);
    // The lead and period meet the specification's bounds at both bins: at DDR5-7600 the drain
    // needs a lead of 44 and a REFab of tRFC 1121 CK needs a period of 474.
    cadence_settings(500, 48, 3);
    env.cfg.seq_cfg.speed_entry = 6'd16;
    wait_reset_release();
    program_registers();
    load_speed_program();
    // Cadence commands restart a quiet wait, so one longer than the gap between two windows
    // would never end. The program waits without targets instead.
    speed_program[2] = tmc_tb_config::instruction(SEQ_WAIT, 8'd0, 8'd0, 480, '0, '0);
    load_program(speed_program, 16);
    for (int n = 0; n < 4; n++) begin
      random_traffic(10, 66, 0, 0);
      wait_cycles($urandom_range(200, 599));
      speed_change(n % 2 == 0 ? second : first);
    end
    wait_idle();
    expect_points(2 * 4);
  endtask

  // Budget 0 and an Alert threshold of 0, with Alerts on both subchannels in the middle of every
  // even interval, so every odd interval is throttled and every even one is not. Each port
  // sends only to rows whose number modulo 4 is its own, so an ACT names its port. No port may
  // cause an ACT in a throttled interval.
  task test_throttle_budget_zero();
    int     intervals = 14;
    longint origin;
    longint interval = 1500;
    int     checked = 0;
    int     throttled_acts = 0;
    int     free_acts = 0;
    longint lines[NUM_PORTS][$];
    int     owner[dram_key_t];
    prac_settings(0, 1, 0);
    env.cfg.prac_cfg.thr_en       = 1;
    env.cfg.prac_cfg.thr_interval = 20'(interval);
    env.cfg.prac_cfg.thr_alerts   = 8'd0;
    env.cfg.prac_cfg.thr_budget   = 12'd0;
    while (lines[0].size() < 200 || lines[1].size() < 200 || lines[2].size() < 200 ||
           lines[3].size() < 200) begin
      longint    line = random_line();
      dram_loc_t loc = env.cfg.decode(line);
      int        port = int'(loc.addr.row) % NUM_PORTS;
      loc.addr.col = '0;
      lines[port].push_back(line);
      owner[tmc_tb_config::key_of(loc.addr)] = port;
    end
    wait_reset_release();
    program_registers();
    origin = prac_written + 2;
    foreach (env.phys[sc]) env.phys[sc].act_log_on = 1;
    backpressure(100, 100);
    for (int i = 0; i < 600; i++)
      for (int p = 0; p < NUM_PORTS; p++) begin
        longint line = lines[p][$urandom_range(0, lines[p].size() - 1)];
        send(p, make($urandom_range(0, 2) == 0, p, line << 6, 1, 5, AXI_BURST_INCR));
      end
    for (int k = 0; k < intervals; k++) begin
      wait_until(origin + k * interval + interval / 2);
      if (k % 2 == 0) foreach (env.phys[sc]) alert_edge(sc);
    end
    wait_until(origin + intervals * interval);
    foreach (env.phys[sc]) env.phys[sc].act_log_on = 0;

    foreach (env.phys[sc])
    foreach (env.phys[sc].act_log[i]) begin
      longint offset = env.phys[sc].act_log[i] / 8 - origin;
      int     k = int'(offset / interval);
      dram_key_t key = env.phys[sc].act_log_row[i];
      int     port = owner.exists(key) ? owner[key] : -1;
      if (offset < 0 || k >= intervals) continue;
      if (port < 0) tmc_tb_log::fail($sformatf("subchannel %0d: ACT at CK %0d to a row no port sent to",
                                               sc, env.phys[sc].act_log[i]));
      if (k % 2 == 0) begin
        free_acts++;
        continue;
      end
      throttled_acts++;
      tmc_tb_log::fail($sformatf(
                       "subchannel %0d: ACT at CK %0d for port %0d in throttled interval %0d (its cycle %0d), budget 0",
                       sc, env.phys[sc].act_log[i], port, k, offset % interval));
    end
    foreach (env.phys[sc]) checked += int'(env.phys[sc].alerts_seen);
    $display("METRIC throttle_budget_zero_acts throttled %0d unthrottled %0d alerts %0d",
             throttled_acts, free_acts, checked);
    if (free_acts == 0) tmc_tb_log::fail("no ACT in the unthrottled intervals, nothing was checked");
    if (checked < intervals) tmc_tb_log::fail($sformatf("only %0d Alerts seen", checked));
  endtask
endclass
