// Top-level tests of PRAC_CTRL writes inside an open ABO window
class tmc_tb_abo_test extends tmc_tb_window_test;

  function new(tmc_tb_env env);
    super.new(env);
  endfunction

  virtual task dispatch(string test, output bit known);
    known = 1;
    case (test)
      "abo_limit_lowered": test_abo_limit_change(32'h3_0101, 32'h0_0101);
      "abo_limit_raised":  test_abo_limit_change(32'h0_0101, 32'h3_0101);
      "abo_limit_ts_end":  test_abo_limit_ts_end();
      "abo_count_change":  test_abo_count_change();
      default:             super.dispatch(test, known);
    endcase
  endtask

  // PRAC_CTRL fields of a register word, before program_registers or write_prac_ctrl
  function void prac_word(bit [31:0] word);
    env.cfg.prac_cfg.prac_en   = word[PRAC_CTRL_PRAC_EN_LSB];
    env.cfg.prac_cfg.raa_en    = word[PRAC_CTRL_RAA_EN_LSB];
    env.cfg.prac_cfg.ts_en     = word[PRAC_CTRL_TS_EN_LSB];
    env.cfg.prac_cfg.thr_en    = word[PRAC_CTRL_THR_EN_LSB];
    env.cfg.prac_cfg.rfm_count = word[PRAC_CTRL_RFM_COUNT_LSB+:PRAC_CTRL_RFM_COUNT_W];
    env.cfg.prac_cfg.act_limit = word[PRAC_CTRL_ACT_LIMIT_LSB+:PRAC_CTRL_ACT_LIMIT_W];
  endfunction

  // The APB driver puts a transfer queued in cycle c into its setup phase in c + 2 and its
  // access phase in c + 3, and the register block answers in the first access cycle.
  task write_prac_at(bit [31:0] word, longint access);
    wait_until(access - 3);
    prac_word(word);
    write_prac_ctrl();
    if (prac_written != access)
      tmc_tb_log::fail($sformatf("PRAC_CTRL write %05h: access phase in cycle %0d, wanted %0d",
                                 word, prac_written, access));
  endtask

  // Full-line reads and writes to random rows from every port while busy is set
  task keep_misses();
    while (busy) begin
      foreach (env.masters[p])
      if (env.masters[p].pending() < 24)
        for (int i = 0; i < 4; i++)
          send(p, make($urandom_range(0, 2) == 0, p, random_line() << 6, 1, 5, AXI_BURST_INCR));
      wait_cycles(8);
    end
  endtask

  // An Alert edge on the subchannel two cycles from now. Returns the cycle of the edge (A) and
  // its reference cycle as the PHY model drives them.
  task alert_now(int sc, output longint alert_cycle, output longint reference_cycle);
    tmc_tb_phy_model phy = env.phys[sc];
    longint          seen = phy.alerts_seen;
    longint          start = env.cycle;
    alert_edge(sc);
    while (phy.alerts_seen == seen) begin
      @(env.tick);
      if (env.cycle - start > 8) tmc_tb_log::fail("Alert edge not driven");
    end
    reference_cycle = phy.pending_reference[phy.pending_reference.size()-1];
    alert_cycle     = reference_cycle - 2;
    if (!phy.alert_driven[alert_cycle] || phy.alert_driven[alert_cycle-1])
      tmc_tb_log::fail($sformatf("subchannel %0d: no Alert edge in cycle %0d", sc, alert_cycle));
  endtask

  task wait_window_closed(int sc, longint limit = 4000);
    longint start = env.cycle;
    while (env.phys[sc].obligations_open()) begin
      @(env.tick);
      if (env.cycle - start > limit)
        tmc_tb_log::fail($sformatf("subchannel %0d: obligation open for %0d cycles", sc, limit));
    end
  endtask

  // The closed window of an Alert, as the ABO checker kept it
  function bit window_of(int sc, longint reference_cycle,
                         output tmc_tb_phy_model::abo_window_t window);
    foreach (env.phys[sc].abo_closed[i])
    if (env.phys[sc].abo_closed[i].reference == 8 * reference_cycle) begin
      window = env.phys[sc].abo_closed[i];
      return 1;
    end
    return 0;
  endfunction

  // ACTs on the slots of the subchannel at CK from or later and before CK to
  function int acts_between(int sc, longint from, longint to);
    int count = 0;
    foreach (env.phys[sc].act_log[i])
      if (env.phys[sc].act_log[i] >= from && env.phys[sc].act_log[i] < to) count++;
    return count;
  endfunction

  // One rank at DDR5-3200 with row misses on every port. In each round an Alert edge on
  // subchannel B finds PRAC_CTRL at first, the register is rewritten to second with its access
  // phase two cycles after R, and a second Alert then finds second. Each Alert must be held to
  // the ACT limit of the cycle after its edge. First is written back before the next round.
  task test_abo_limit_change(bit [31:0] first, bit [31:0] second);
    int    sc = 1;
    int    checked = 0;
    int    after_write = 0;
    int    before_edge = 0;
    int    later = 0;
    string tag;
    prac_word(first);
    env.cfg.random_alert    = 0;
    env.cfg.alert_threshold = 0;
    tag = first[PRAC_CTRL_ACT_LIMIT_LSB+:2] > second[PRAC_CTRL_ACT_LIMIT_LSB+:2] ?
        "lowered" : "raised";
    wait_reset_release();
    program_registers();
    foreach (env.phys[s]) env.phys[s].act_log_on = 1;
    backpressure(100, 100);
    busy = 1;
    fork
      keep_misses();
    join_none
    wait_cycles(600);

    for (int n = 0; n < 8; n++) begin
      longint                        alert_cycle;
      longint                        reference_cycle;
      longint                        second_alert;
      longint                        second_reference;
      tmc_tb_phy_model::abo_window_t window;
      tmc_tb_phy_model::abo_window_t next_window;
      int                            acts_before;
      int                            acts_after;
      wait_cycles($urandom_range(200, 400));
      alert_now(sc, alert_cycle, reference_cycle);
      write_prac_at(second, reference_cycle + 2);
      tmc_tb_log::info($sformatf(
                       "round %0d: Alert edge on subchannel %0d in cycle %0d, R %0d, PRAC_CTRL %05h written in cycle %0d",
                       n, sc, alert_cycle, reference_cycle, second, prac_written));
      wait_window_closed(sc);
      wait_cycles($urandom_range(20, 80));
      alert_now(sc, second_alert, second_reference);
      wait_cycles(4);
      wait_window_closed(sc);
      write_prac_at(first, env.cycle + 3);

      if (!window_of(sc, reference_cycle, window) || !window_of(sc, second_reference, next_window))
        tmc_tb_log::fail($sformatf("round %0d: an Alert of subchannel %0d opened no window", n,
                                   sc));
      acts_before = acts_between(sc, window.start, 8 * (reference_cycle + 3));
      acts_after  = acts_between(sc, 8 * (reference_cycle + 3), window.first_rfm);
      if (acts_between(sc, 8 * (alert_cycle - 16), 8 * alert_cycle) > 0) before_edge++;
      if (acts_before > 0) checked++;
      if (acts_before > 0 && acts_after > 0) after_write++;
      later += next_window.acts;
      tmc_tb_log::info($sformatf(
                       "round %0d: window of limit %0d took %0d ACTs before the write applied and %0d after it, first RFMab at CK %0d; the Alert edge in cycle %0d found limit %0d and took %0d",
                       n, window.limit, acts_before, acts_after, window.first_rfm, second_alert,
                       next_window.limit, next_window.acts));
    end
    busy = 0;
    wait_idle();
    wait_obligations();
    $display("METRIC abo_limit_%s rounds %0d with an ACT before the write %0d and after it %0d, ACTs of the later windows %0d",
             tag, 8, checked, after_write, later);
    require_case("ACTs waiting before the Alert edge", before_edge);
    if (tag == "lowered") begin
      require_case("windows with an ACT between S and the write", checked);
      require_case("windows with ACTs before and after the write", after_write);
    end else require_case("ACTs in the windows opened after the write", later);
    report_abo({"limit_", tag});
  endtask

  // A cycle at least 200 cycles after the last cadence window and 300 before the next one
  task wait_mid_period(int sc);
    tmc_tb_phy_model phy = env.phys[sc];
    while (env.cycle + 300 >= phy.cadence_next - phy.cadence_lead ||
           env.cycle <= phy.cadence_close + 200)
      @(env.tick);
  endtask

  // Timing-safe mode with PRAC-1 and act_limit 3, period 1500 and lead 24. An Alert edge on
  // subchannel B lands between two cadence windows, and once its window has taken two ACTs
  // PRAC_CTRL is written to 0x100, which ends the mode and clears prac_en and act_limit. The
  // window keeps its limit of 3 and its obligation is served as usual. The mode is then
  // entered again for the next round. ACTs come about one a cycle, so the write is queued
  // when the window has taken push ACTs, and push follows what the write found.
  task test_abo_limit_ts_end();
    int sc = 1;
    int ended = 0;
    int third = 0;
    int tries = 0;
    int push = 2;
    prac_word(32'h3_0105);
    cadence_settings(1500, 24, 1);
    env.cfg.random_alert    = 0;
    env.cfg.alert_threshold = 0;
    wait_reset_release();
    program_registers();
    foreach (env.phys[s]) env.phys[s].act_log_on = 1;
    backpressure(100, 100);
    busy = 1;
    fork
      keep_misses();
    join_none

    while (ended < 4) begin
      longint                        alert_cycle;
      longint                        reference_cycle;
      longint                        written;
      longint                        start;
      tmc_tb_phy_model::abo_window_t window;
      tmc_tb_phy_model               phy = env.phys[sc];
      bit                            taken = 0;
      int                            acts_before;
      int                            acts_after;
      if (++tries > 40) tmc_tb_log::fail("no Alert window had two ACTs at the write in 40 tries");
      wait_cycles($urandom_range(50, 300));
      wait_mid_period(sc);
      alert_now(sc, alert_cycle, reference_cycle);
      start = env.cycle;
      while (!taken && env.cycle - start < 60) begin
        @(env.tick);
        if (phy.abo_windows[0].size() > 0 && phy.abo_windows[0][0].acts >= push) taken = 1;
        if (env.cycle > reference_cycle && phy.abo_windows[0].size() == 0) break;
      end
      if (!taken) begin
        wait_window_closed(sc);
        continue;
      end
      prac_word(32'h0_0100);
      write_prac_ctrl();
      written = prac_written;
      tmc_tb_log::info($sformatf(
                       "Alert edge on subchannel %0d in cycle %0d, R %0d, PRAC_CTRL 00100 written in cycle %0d",
                       sc, alert_cycle, reference_cycle, written));
      wait_window_closed(sc);
      if (!window_of(sc, reference_cycle, window))
        tmc_tb_log::fail($sformatf("Alert with R %0d opened no window", reference_cycle));
      acts_before = acts_between(sc, window.start, 8 * (written + 1));
      acts_after  = acts_between(sc, 8 * (written + 1), window.first_rfm);
      tmc_tb_log::info($sformatf(
                       "window of limit %0d: %0d ACTs before the write applied and %0d after it, first RFMab at CK %0d",
                       window.limit, acts_before, acts_after, window.first_rfm));
      if (acts_before == 2 && window.first_rfm > 8 * written) begin
        ended++;
        if (acts_after > 0) third++;
      end
      if (acts_before > 2 && push > 0) push--;
      if (acts_before < 2) push++;
      wait_cycles($urandom_range(100, 300));
      prac_word(32'h3_0105);
      write_prac_ctrl();
    end
    busy = 0;
    wait_idle();
    wait_obligations();
    $display("METRIC abo_limit_ts_end windows %0d with an ACT after the write %0d", ended, third);
    report_abo("limit_ts_end");
  endtask

  // PRAC_CTRL changes between PRAC-4 and PRAC-1 (act_limit 2) inside the windows of Alerts on
  // subchannel B, in six kinds of round:
  //   0: PRAC-4 at the edge, PRAC-1 written two cycles after R
  //   1: PRAC-1 at the edge, PRAC-4 written two cycles after R
  //   2: PRAC-4 at the edge, PRAC-1 written after the rank's first RFMab
  //   3: PRAC-4 at the edge, PRAC-1 written two cycles after R and a second Alert after the
  //      first RFMab, which reloads the count to its own 1
  //   4: as 3 with the second Alert before the first RFMab
  //   5: PRAC-1 at the edge, PRAC-4 written two cycles after R and a second Alert before the
  //      first RFMab, which reloads the count to its own 4
  // The last Alert of each round must receive exactly the RFMab count of the cycle after its
  // edge, counted on the slots from its R to the next ACT to the rank.
  task test_abo_count_change();
    int        sc = 1;
    bit [31:0] four = 32'h2_0401;
    bit [31:0] one = 32'h2_0101;
    longint    alert_cycles[$];
    longint    references[$];
    int        counts[$];
    prac_word(four);
    env.cfg.random_alert    = 0;
    env.cfg.alert_threshold = 0;
    wait_reset_release();
    program_registers();
    foreach (env.phys[s]) env.phys[s].act_log_on = 1;
    backpressure(100, 100);
    busy = 1;
    fork
      keep_misses();
    join_none
    wait_cycles(600);

    for (int n = 0; n < 18; n++) begin
      int              kind = n % 6;
      bit [31:0]       start_word = kind inside {1, 5} ? one : four;
      bit [31:0]       next_word = kind inside {1, 5} ? four : one;
      bit [31:0]       last_word = start_word;
      longint          alert_cycle;
      longint          reference_cycle;
      tmc_tb_phy_model phy = env.phys[sc];
      if (prac_written > 0 && env.cfg.prac_cfg.rfm_count !=
          start_word[PRAC_CTRL_RFM_COUNT_LSB+:PRAC_CTRL_RFM_COUNT_W]) begin
        prac_word(start_word);
        write_prac_ctrl();
      end
      wait_cycles($urandom_range(200, 400));
      alert_now(sc, alert_cycle, reference_cycle);
      if (kind == 2) begin
        while (!phy.obligation[0].first_done) @(env.tick);
        write_prac_at(next_word, env.cycle + 3);
      end else write_prac_at(next_word, reference_cycle + 2);
      tmc_tb_log::info($sformatf(
                       "round %0d: Alert edge in cycle %0d, R %0d with PRAC_CTRL %05h, %05h written in cycle %0d",
                       n, alert_cycle, reference_cycle, start_word, next_word, prac_written));
      if (kind >= 3) begin
        if (kind == 3) begin
          while (phy.obligation[0].open && !phy.obligation[0].first_done) @(env.tick);
          if (!phy.obligation[0].open)
            tmc_tb_log::fail("PRAC-4 obligation met by its first RFMab");
        end
        alert_now(sc, alert_cycle, reference_cycle);
        last_word = next_word;
        tmc_tb_log::info($sformatf(
                         "round %0d: second Alert edge in cycle %0d, R %0d, with %0d RFMab owed before it",
                         n, alert_cycle, reference_cycle, phy.obligation[0].rfm_left));
      end
      alert_cycles.push_back(alert_cycle);
      references.push_back(reference_cycle);
      counts.push_back(phy_rfm_count(last_word));
      wait_window_closed(sc);
    end
    busy = 0;
    wait_idle();
    wait_obligations();

    foreach (references[i]) begin
      longint from = 8 * references[i];
      longint stop = i + 1 < references.size() ? 8 * references[i+1] : NEVER;
      longint first = NEVER;
      int     received = 0;
      foreach (env.phys[sc].rfm_times[j]) begin
        longint t = env.phys[sc].rfm_times[j];
        if (t < from || t >= stop) continue;
        if (first == NEVER) first = t;
        if (acts_between(sc, first, t) > 0) break;
        received++;
      end
      tmc_tb_log::info($sformatf("Alert with R %0d: %0d RFMab, its count %0d", references[i],
                                 received, counts[i]));
      if (received != counts[i])
        tmc_tb_log::fail($sformatf(
                         "subchannel %0d: Alert with edge in cycle %0d received %0d RFMab before the next ACT, its own count is %0d",
                         sc, alert_cycles[i], received, counts[i]));
    end
    $display("METRIC abo_count_change alerts %0d", references.size());
    report_abo("count_change");
  endtask

  function int phy_rfm_count(bit [31:0] word);
    tmc_prac_cfg_t regs = '0;
    regs.rfm_count = word[PRAC_CTRL_RFM_COUNT_LSB+:PRAC_CTRL_RFM_COUNT_W];
    return tmc_tb_phy_model::rfm_count_of(regs);
  endfunction
endclass
