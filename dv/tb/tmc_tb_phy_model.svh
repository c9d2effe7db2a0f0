// PHY model of one subchannel
class tmc_tb_phy_model;
  typedef struct {
    longint start;
    int     rank;
    bit     write;
  } bus_use_t;

  typedef struct {
    longint      first_ui;
    tmc_tb_burst burst;
    int          received;
    burst_t      beats;
    dram_key_t   key;
  } write_window_t;

  typedef struct {
    tmc_tb_burst burst;
    int          beat;
  } read_ui_t;

  // Rank obligation: the RFMab still owed since the latest Alert, and whether its sequence has
  // started (first_done), which holds ACTs off until the count is served. Each Alert keeps its
  // own window until the rank's first RFMab from its reference cycle on.
  typedef struct {
    bit     open;
    longint reference;
    int     acts;
    int     rfm_left;
    bit     first_done;
    bit     sequence_started;
  } obligation_t;

  typedef struct {
    longint reference;
    longint start;
    longint deadline;
    int     acts;
    int     limit;
    longint first_rfm;
  } abo_window_t;

  typedef struct {
    tmc_cmd_e kind;
    int       rank;
    longint   ck;
  } cadence_slot_t;

  // one command of the init program as a rank must see it
  typedef struct {
    tmc_cmd_e kind;
    bit [7:0] mra;
    bit [7:0] mrd;
    longint   gap;
  } init_step_t;

  int                sc;
  tmc_tb_config      cfg;
  tmc_tb_ecc         ecc;
  tmc_tb_ddr5_device devices                [MAX_RANKS];
  tmc_tb_scoreboard  scoreboard;
  tmc_tb_coverage    coverage;

  // CA bus and data bus
  longint            ca_spill;
  bus_use_t          bus_recent             [        $];
  longint            last_rd_command;

  // write data
  write_window_t     write_windows          [        $];

  // read data
  read_ui_t          read_schedule[longint];
  longint            read_shift;
  longint            reads_issued;
  longint            delay_read_index;
  int                delay_cycles;

  // Alert and ABO
  bit                alert_driven[longint];
  bit                temp_driven[longint];
  bit                alert_pipe             [        $];
  longint            pending_reference      [        $];
  obligation_t       obligation             [MAX_RANKS];
  abo_window_t       abo_windows            [MAX_RANKS][$];
  abo_window_t       abo_closed             [        $];
  bit                random_alert_on;
  tmc_prac_cfg_t     prac_applied           [        $];
  longint            prac_from              [        $];
  int                last_rfm_count;
  longint            random_alert_until;

  // Timing-safe cadence, from PRAC_CTRL and PRAC_TS as they apply. Each point owes its RFMab
  // and REFab at fixed CKs. A point whose window sees an open obligation may have them moved:
  // its RFMab are then not counted, and its REFab is owed until the next window opens. Outside
  // the windows a REFab may also come from the quiesce of a power step.
  tmc_prac_cfg_t     cadence_regs;
  tmc_prac_cfg_t     cadence_written;
  longint            cadence_write_at;
  longint            cadence_entry;
  longint            cadence_next;
  longint            cadence_lead;
  int                cadence_index;
  int                cadence_since_ref;
  longint            cadence_point;
  int                cadence_point_index;
  longint            cadence_open;
  longint            cadence_close;
  bit                cadence_moved;
  cadence_slot_t     cadence_due            [        $];
  longint            cadence_ref_by         [MAX_RANKS];
  bit                cadence_asleep         [MAX_RANKS];
  int                cadence_ref_point      [MAX_RANKS];
  longint            cadence_points;
  longint            cadence_points_moved;

  // one Alert edge placed after a command seen on the slots
  bit                edge_armed;
  string             edge_event;
  int                edge_nth;
  int                edge_offset;
  bit                edge_quiet;
  int                edge_seen;
  int                edge_rank;
  longint            edge_cause;
  longint            edge_cycle;
  longint            edge_driven;
  bit                own_alert              [MAX_RANKS];
  longint            own_alert_ck           [MAX_RANKS];

  // init program, power and clock change
  bit                init_armed;
  init_step_t        init_steps             [MAX_RANKS][$];
  longint            init_last              [MAX_RANKS];
  longint            init_free_at           [MAX_RANKS];
  longint            init_tail              [MAX_RANKS];
  bit                init_interleave;
  bit                clk_req;
  longint            clk_req_cycle;
  longint            clk_ack_at;
  bit                clk_ack;
  bit                dram_reset_low;
  longint            dram_reset_last;
  longint            dram_reset_first;
  longint            dram_reset_end;
  bit                program_due            [MAX_RANKS];
  bit                parked;
  longint            unpark_at;

  // Shadow apply. The copy cycle c is not seen at the ports, so every command-free run of six
  // cycles after the pulse ([c - 2, c + 3]) is a candidate, with its own rank models in the new
  // set, and the models without the copy go on in the old set. A violation is reported only
  // once no candidate and not the old models explain the commands.
  bit                shadow_pending;
  longint            shadow_pulse;
  tmc_timing_t       shadow_new;
  bit                shadow_old_alive;
  string             shadow_failure;
  tmc_tb_ddr5_device copy_candidate         [MAX_RANKS][$];
  longint            copy_cycle             [        $];

  // ABO and refresh figures
  longint            alerts_seen;
  longint            obligations_met;
  int                worst_acts;
  longint            worst_first_rfm;
  longint            worst_from_reference;
  longint            last_maintenance_cycle;
  longint            alerts_at_limit;
  longint            alerts_in_sequence;
  longint            alerts_in_rfc;
  longint            alerts_in_rfcsb;
  longint            alerts_in_xs;
  longint            alerts_in_power_down;
  longint            alerts_all_asleep;
  longint            alerts_some_asleep;
  longint            alerts_in_dram_reset;
  longint            obligations_dropped;
  longint            program_refs;
  longint            rfm_times               [$];
  longint            ref_times               [$];
  bit                act_log_on;
  bit                command_log_on;
  tmc_phy_cmd_t      command_log             [$];
  longint            command_log_ck          [$];
  longint            act_log                 [$];
  dram_key_t         act_log_row             [$];

  // maintenance repeats and write batches
  tmc_phy_cmd_t      maintenance_recent      [$];
  longint            maintenance_recent_cycle[$];
  longint            writes_issued;
  int                batch_writes;
  longint            batch_last_write;
  longint            batch_split;
  longint            batch_host_read;
  bit                fill_unsure             [dram_key_t];
  bit                batch_low_armed;
  bit                batch_low_reached;
  int                batch_longest;
  longint            batch_low_ends;
  longint            batch_checked;
  longint            read_unready_last;
  dram_key_t         ready_reads             [longint][$];
  dram_key_t         reads_issued_at         [longint][$];

  // statistics
  longint            bus_starts             [        $];
  longint            command_count          [tmc_cmd_e];
  longint            row_hits;
  longint            row_misses;
  longint            last_command_cycle;
  longint            last_traffic_cycle;

  function new(int sc, tmc_tb_config cfg, tmc_tb_ecc ecc, tmc_tb_scoreboard scoreboard,
               tmc_tb_coverage coverage);
    this.sc         = sc;
    this.cfg        = cfg;
    this.ecc        = ecc;
    this.scoreboard = scoreboard;
    this.coverage   = coverage;
    for (int r = 0; r < MAX_RANKS; r++) devices[r] = new(sc, r, cfg);
    delay_read_index = -1;
    delay_cycles     = 0;
    clear_figures();
    reset_state();
  endfunction

  function void reset_state();
    ca_spill = LONG_AGO;
    bus_recent.delete();
    last_rd_command = LONG_AGO;
    write_windows.delete();
    read_schedule.delete();
    read_shift = 0;
    alert_pipe.delete();
    pending_reference.delete();
    temp_driven.delete();
    for (int r = 0; r < MAX_RANKS; r++) begin
      obligation[r].open = 0;
      abo_windows[r].delete();
      own_alert[r]       = 0;
      devices[r].reset_state();
      init_steps[r].delete();
      init_last[r]    = LONG_AGO;
      init_free_at[r] = cfg.maintenance ? NEVER : LONG_AGO;
      init_tail[r]    = 0;
    end
    init_armed             = cfg.maintenance;
    init_interleave        = 0;
    edge_armed             = 0;
    edge_cycle             = NEVER;
    edge_driven            = NEVER;
    prac_applied.delete();
    prac_from.delete();
    last_rfm_count         = 0;
    random_alert_on        = 0;
    random_alert_until     = 0;
    clk_req                = 0;
    clk_ack                = 0;
    clk_ack_at             = NEVER;
    dram_reset_low         = 1;
    dram_reset_last        = LONG_AGO;
    dram_reset_first       = LONG_AGO;
    dram_reset_end         = LONG_AGO;
    foreach (program_due[r]) program_due[r] = 0;
    parked                 = 0;
    unpark_at              = NEVER;
    if (cfg.maintenance) park(0);
    reads_issued           = 0;
    last_maintenance_cycle = LONG_AGO;
    last_command_cycle     = LONG_AGO;
    shadow_pending         = 0;
    copy_cycle.delete();
    foreach (copy_candidate[r]) copy_candidate[r].delete();
    maintenance_recent.delete();
    maintenance_recent_cycle.delete();
    writes_issued          = 0;
    batch_writes           = 0;
    batch_last_write       = LONG_AGO;
    batch_split            = NEVER;
    batch_host_read        = NEVER;
    fill_unsure.delete();
    batch_low_armed        = 0;
    batch_low_reached      = 0;
    read_unready_last      = NEVER;
    ready_reads.delete();
    reads_issued_at.delete();
    cadence_regs           = '0;
    cadence_write_at       = NEVER;
    cadence_open           = NEVER;
    cadence_close          = LONG_AGO;
    cadence_due.delete();
    foreach (cadence_ref_by[r]) cadence_ref_by[r] = NEVER;
  endfunction

  function void arm_shadow(longint pulse, tmc_timing_t next);
    shadow_pending   = 1;
    shadow_pulse     = pulse;
    shadow_new       = next;
    shadow_old_alive = 1;
    shadow_failure   = "";
    copy_cycle.delete();
    foreach (copy_candidate[r]) copy_candidate[r].delete();
  endfunction

  // Copy in cycle c, if cycles c - 2 to c + 3 are free of commands and every constraint of the
  // old set has ended by the end of cycle c.
  function void add_candidate(longint c);
    if (!shadow_old_alive || c <= shadow_pulse || last_command_cycle >= c - 2) return;
    for (int r = 0; r < cfg.ranks; r++) if (devices[r].timing_end() > 8 * (c + 1)) return;
    for (int r = 0; r < cfg.ranks; r++) begin
      tmc_tb_ddr5_device made = new devices[r];
      made.storage.delete();
      made.drop_history();
      copy_candidate[r].push_back(made);
    end
    copy_cycle.push_back(c);
    tmc_tb_log::debug($sformatf("subchannel %0d: timing set copy may lie in cycle %0d", sc, c));
  endfunction

  function void drop_candidate(int i, string failure);
    shadow_failure = failure;
    copy_cycle.delete(i);
    foreach (copy_candidate[r]) copy_candidate[r].delete(i);
  endfunction

  // A command of a pending apply, on every candidate. The models without the copy have
  // already taken it.
  function void shadow_command(tmc_phy_cmd_t cmd, longint t, tmc_tb_ddr5_device device);
    tmc_timing_t saved = cfg.tim;
    int          r = int'(cmd.rank);
    if (device.violations.size() > 0 && shadow_old_alive) begin
      shadow_old_alive = 0;
      shadow_failure   = $sformatf("%s (%s)", device.violations[0], show(cmd, t));
    end
    cfg.tim = shadow_new;
    for (int i = copy_cycle.size() - 1; i >= 0; i--) begin
      tmc_tb_ddr5_device candidate = copy_candidate[r][i];
      tmc_tb_burst       unused;
      bit                hit;
      candidate.violations.delete();
      unused = candidate.command(cmd, t, hit);
      if (candidate.violations.size() > 0)
        drop_candidate(i, $sformatf("%s (%s, copy in cycle %0d)", candidate.violations[0],
                                    show(cmd, t), copy_cycle[i]));
    end
    cfg.tim = saved;
    device.violations.delete();
    if (!shadow_old_alive && copy_cycle.size() == 0)
      device.violations.push_back({"with no timing set copy point that fits: ", shadow_failure});
  endfunction

  // The sequence has ended, so the copy has been made. The latest candidate stays.
  function void commit_shadow(longint now);
    int last;
    if (!shadow_pending) return;
    add_candidate(now - 3);
    shadow_pending = 0;
    if (copy_cycle.size() == 0) begin
      fail($sformatf("shadow apply ended with no command-free gap after the pulse in which the copy fits the old set, or each broke the new set: %s",
                     shadow_failure));
      return;
    end
    last = copy_cycle.size() - 1;
    tmc_tb_log::info($sformatf("subchannel %0d: timing set copy taken in cycle %0d", sc,
                               copy_cycle[last]));
    for (int r = 0; r < cfg.ranks; r++) begin
      copy_candidate[r][last].storage = devices[r].storage;
      devices[r] = copy_candidate[r][last];
    end
    copy_cycle.delete();
    foreach (copy_candidate[r]) copy_candidate[r].delete();
  endfunction

  function void clear_figures();
    alerts_seen          = 0;
    obligations_met      = 0;
    worst_acts           = 0;
    worst_first_rfm      = 0;
    worst_from_reference = 0;
    alerts_at_limit      = 0;
    alerts_in_sequence   = 0;
    alerts_in_rfc        = 0;
    alerts_in_rfcsb      = 0;
    alerts_in_xs         = 0;
    alerts_in_power_down = 0;
    alerts_all_asleep    = 0;
    alerts_some_asleep   = 0;
    alerts_in_dram_reset = 0;
    obligations_dropped  = 0;
    program_refs         = 0;
    cadence_points       = 0;
    cadence_points_moved = 0;
    rfm_times.delete();
    ref_times.delete();
    batch_longest        = 0;
    batch_low_ends       = 0;
    batch_checked        = 0;
  endfunction

  // Every rank must first see exactly the commands of the init program, in order and with its
  // waits, and nothing else until the waits after its last one have passed. A program that runs
  // after a drain (interleave) may follow other commands, and from its first command on only
  // RFMab may come between its commands.
  function void expect_program(tmc_seq_instr_t steps[$], int entry, bit interleave = 0);
    longint waited[MAX_RANKS];
    foreach (waited[r]) begin
      waited[r] = 0;
      init_steps[r].delete();
      init_last[r] = LONG_AGO;
    end
    for (int i = entry; i < steps.size() && steps[i].op != SEQ_END; i++) begin
      tmc_seq_instr_t step = steps[i];
      if (step.op == SEQ_WAIT) begin
        foreach (waited[r]) waited[r] += step.wait_cycles;
        continue;
      end
      if (!(step.op inside {SEQ_MRW, SEQ_MRR, SEQ_MPC}) || !step.sc_mask[sc]) continue;
      for (int r = 0; r < cfg.ranks; r++) begin
        init_step_t item;
        if (!step.rank_mask[r]) continue;
        item.kind = step.op == SEQ_MRW ? CMD_MRW : step.op == SEQ_MRR ? CMD_MRR : CMD_MPC;
        item.mra  = step.op == SEQ_MPC ? 8'h0 : step.mra;
        item.mrd  = step.op == SEQ_MRR ? 8'h0 : step.mrd;
        item.gap  = waited[r];
        init_steps[r].push_back(item);
        waited[r] = 0;
      end
    end
    foreach (init_tail[r]) begin
      init_tail[r]    = waited[r];
      init_free_at[r] = init_steps[r].size() == 0 ? LONG_AGO : NEVER;
    end
    init_armed      = 1;
    init_interleave = interleave;
  endfunction

  // A program may be pre-empted by RFMab, by the REFab of a rank at its postponement limit and by
  // the cadence's PREab and REFab.
  function bit preempting(tmc_phy_cmd_t cmd);
    tmc_tb_ddr5_device device = devices[cmd.rank];
    if (cmd.cmd == CMD_RFMAB) return 1;
    if (cmd.cmd inside {CMD_PREAB, CMD_REFAB} && cadence_regs.ts_en) return 1;
    return cmd.cmd == CMD_REFAB && device.refresh_on && device.debt >= device.postpone_limit();
  endfunction

  function bit init_done(int rank);
    return init_steps[rank].size() == 0 && init_free_at[rank] != NEVER;
  endfunction

  function void init_check(tmc_phy_cmd_t cmd, longint t, longint cycle);
    int         r = int'(cmd.rank);
    bit         mode = cmd.cmd inside {CMD_MRW, CMD_MRR, CMD_MPC};
    init_step_t step;
    if (!init_armed) return;

    // mode register commands come only from a loaded program
    if (init_steps[r].size() == 0) begin
      if (mode) fail($sformatf("%s to rank %0d with no program command due", show(cmd, t), r));
      else if (cycle < init_free_at[r] && !(init_interleave && preempting(cmd)))
        fail($sformatf("%s before the init program of rank %0d ended", show(cmd, t), r));
      else if (cycle < init_free_at[r] && cmd.cmd == CMD_REFAB) program_refs++;
      return;
    end
    if (!init_interleave && !mode && preempting(cmd)) begin
      if (cmd.cmd == CMD_REFAB) program_refs++;
      return;
    end
    if (init_interleave && !mode) begin
      if (init_last[r] != LONG_AGO && !preempting(cmd))
        fail($sformatf("%s inside the program of rank %0d", show(cmd, t), r));
      if (init_last[r] != LONG_AGO && cmd.cmd == CMD_REFAB) program_refs++;
      return;
    end

    step = init_steps[r][0];
    if (cmd.cmd != step.kind || cmd.mra != step.mra || cmd.mrd != step.mrd)
      fail($sformatf(
           "%s during the init program of rank %0d, expected %s mra %02h mrd %02h",
           show(cmd, t),
           r,
           step.kind.name(),
           step.mra,
           step.mrd
           ));
    if (init_last[r] != LONG_AGO && cycle < init_last[r] + step.gap)
      fail($sformatf(
           "%s only %0d cycles after the previous program command, wait %0d",
           show(cmd, t),
           cycle - init_last[r],
           step.gap
           ));
    void'(init_steps[r].pop_front());
    init_last[r] = cycle;
    if (init_steps[r].size() == 0) init_free_at[r] = cycle + init_tail[r];
  endfunction

  // The edge goes on the pin offset cycles after the nth matching command, "MR" matching any
  // mode register command. A quiet edge is the rank's own Alert, placed in the cycle that holds
  // the CK where the alert quiet time after that command ends, plus offset.
  //
  // QUIET is the Alert of rank nth - 1 at the end of the quiet time of its latest ACT or
  // precharge. Each new load point moves the edge until it is on the pin.
  function void place_edge(string event_name, int nth, int offset, bit quiet = 0);
    edge_armed  = 1;
    edge_event  = event_name;
    edge_nth    = nth;
    edge_offset = offset;
    edge_quiet  = quiet || event_name == "QUIET";
    edge_seen   = 0;
    edge_cycle  = NEVER;
    edge_driven = NEVER;
    if (event_name == "QUIET") quiet_edge(tmc_tb_log::cycle + 1);
  endfunction

  function void quiet_edge(longint cycle);
    longint load = devices[edge_nth-1].quiet_load;
    edge_rank  = edge_nth - 1;
    edge_cause = load;
    edge_cycle = (load + longint'(cfg.tim.t_alert_quiet)) / 8 + edge_offset;
    if (edge_cycle <= cycle) edge_cycle = cycle + 1;
  endfunction

  function void edge_trigger(tmc_phy_cmd_t cmd, longint t, longint cycle);
    tmc_cmd_e kind = cmd.cmd;
    bit       match = edge_event == "MR" ? kind inside {CMD_MRW, CMD_MRR, CMD_MPC} :
        {"CMD_", edge_event} == kind.name();
    if (edge_armed && edge_event == "QUIET" && int'(cmd.rank) == edge_nth - 1 &&
        kind inside {CMD_ACT, CMD_PREPB, CMD_PREAB, CMD_RDA, CMD_WRA}) begin
      quiet_edge(cycle);
      tmc_tb_log::debug($sformatf("subchannel %0d: quiet edge of rank %0d moved to cycle %0d", sc,
                                  edge_rank, edge_cycle));
    end
    if (!edge_armed || !match) return;
    edge_seen++;
    if (edge_seen != edge_nth) return;
    edge_armed = 0;
    edge_rank  = int'(cmd.rank);
    edge_cause = t;
    edge_cycle = edge_quiet ? (t + longint'(cfg.tim.t_alert_quiet)) / 8 + edge_offset :
        cycle + edge_offset;
    if (edge_cycle <= cycle) edge_cycle = cycle + 1;
    tmc_tb_log::info($sformatf("subchannel %0d: %s %0d seen at CK %0d, Alert edge placed in cycle %0d",
                               sc, edge_event, edge_nth, t, edge_cycle));
  endfunction

  function void fail(string message);
    tmc_tb_log::fail($sformatf("subchannel %0d: %s", sc, message));
  endfunction

  function string show(tmc_phy_cmd_t cmd, longint t);
    tmc_cmd_e kind = cmd.cmd;
    return $sformatf(
      "%s CK %0d rank %0d bg %0d ba %0d row %0h col %0h mra %02h mrd %02h",
      kind.name(),
      t,
      cmd.rank,
      cmd.bg,
      cmd.ba,
      cmd.row,
      cmd.col,
      cmd.mra,
      cmd.mrd
    );
  endfunction

  // fields a command does not use must be zero
  function bit fields_clean(tmc_phy_cmd_t cmd);
    bit uses_bank = cmd.cmd inside {CMD_ACT, CMD_RD, CMD_RDA, CMD_WR, CMD_WRA, CMD_PREPB};
    bit uses_ba = uses_bank || cmd.cmd == CMD_REFSB;
    if (!uses_bank && cmd.bg != 0) return 0;
    if (!uses_ba && cmd.ba != 0) return 0;
    if (cmd.cmd != CMD_ACT && cmd.row != 0) return 0;
    if (!is_column(cmd.cmd) && cmd.col != 0) return 0;
    if (!(cmd.cmd inside {CMD_MRW, CMD_MRR}) && cmd.mra != 0) return 0;
    if (!(cmd.cmd inside {CMD_MRW, CMD_MPC}) && cmd.mrd != 0) return 0;
    return 1;
  endfunction

  function void observe(tb_dut_out_t o, longint cycle, bit deep_reset, bit in_reset);
    tmc_phy_cmd_t slots   [$];
    longint       times   [$];
    bit           occupied[longint];
    if (deep_reset) begin
      if (o.phy_cmd[sc][0].valid || o.phy_cmd[sc][1].valid || o.phy_wdata_en[sc] != 0)
        fail("command or write enable in reset");
      return;
    end
    if (in_reset) return;
    dram_reset_edges(!o.dram_reset_n[sc], cycle);
    if (parked && cycle >= unpark_at) begin
      parked = 0;
      if (!dram_reset_low) foreach (devices[r]) devices[r].release_refresh(cycle);
    end

    // ABO windows open at the reference cycle R, unless the DRAM reset is asserted in R - 1 or
    // R. An asserted DRAM reset drops every open obligation.
    while (pending_reference.size() > 0 && pending_reference[0] <= cycle) begin
      longint reference_cycle = pending_reference.pop_front();
      if (dram_reset_last >= reference_cycle - 1) alerts_in_dram_reset++;
      else open_obligations(reference_cycle);
    end
    if (dram_reset_low)
      for (int r = 0; r < MAX_RANKS; r++)
      if (obligation[r].open) begin
        obligation[r].open = 0;
        abo_windows[r].delete();
        obligations_dropped++;
      end

    // refresh phase, with the temperature flag two flops behind the pin
    for (int r = 0; r < cfg.ranks; r++) begin
      bit          temp = temp_driven.exists(cycle - 2) && temp_driven[cycle-2];
      tmc_timing_t saved = cfg.tim;
      devices[r].advance_refresh(cycle, temp);
      cfg.tim = shadow_new;
      foreach (copy_candidate[r][i]) copy_candidate[r][i].advance_refresh(cycle, temp);
      cfg.tim = saved;
    end

    clock_change(o.phy_clk_chg_req[sc], cycle);
    cadence_step(cycle);

    // slots, CA bus
    if (ca_spill == 8 * cycle) occupied[8*cycle] = 1;
    for (int s = 0; s < NUM_SLOTS; s++) begin
      tmc_phy_cmd_t cmd = o.phy_cmd[sc][s];
      longint       t = 8 * cycle + cmd.phase;
      if (!cmd.valid) continue;
      if (cmd.cmd == CMD_NOP || int'(cmd.cmd) > int'(CMD_SRX))
        fail($sformatf("slot %0d carries code %0d", s, cmd.cmd));
      if ((s == 0) != is_column(cmd.cmd)) fail($sformatf("%s in slot %0d", show(cmd, t), s));
      if (!fields_clean(cmd)) fail($sformatf("unused fields not zero in %s", show(cmd, t)));
      if (int'(cmd.rank) >= cfg.ranks)
        fail($sformatf("rank %0d not enabled, %s", cmd.rank, show(cmd, t)));
      for (int k = 0; k < (is_two_ck(cmd.cmd) ? 2 : 1); k++) begin
        if (occupied.exists(t + k))
          fail($sformatf("CA bus CK %0d used twice, %s", t + k, show(cmd, t)));
        occupied[t+k] = 1;
      end
      if (is_two_ck(cmd.cmd) && cmd.phase == 7) ca_spill = t + 1;
      slots.push_back(cmd);
      times.push_back(t);
    end
    if (slots.size() == 2 && times[1] < times[0]) begin
      tmc_phy_cmd_t first = slots[1];
      longint       first_time = times[1];
      slots[1] = slots[0];
      times[1] = times[0];
      slots[0] = first;
      times[0] = first_time;
    end
    if (shadow_pending && slots.size() > 0) add_candidate(cycle - 4);
    batch_observe(cycle);
    foreach (slots[i]) execute(slots[i], times[i], cycle);

    take_write_data(o, cycle);
    check_obligations(cycle);
    cadence_finish(cycle);

    // refresh debt at the end of the cycle
    for (int r = 0; r < cfg.ranks; r++) begin
      devices[r].violations.delete();
      devices[r].finish_refresh(cycle);
      if (shadow_pending) begin
        for (int i = copy_cycle.size() - 1; i >= 0; i--) begin
          copy_candidate[r][i].violations.delete();
          copy_candidate[r][i].finish_refresh(cycle);
          if (copy_candidate[r][i].violations.size() > 0)
            drop_candidate(i, $sformatf("rank %0d: %s, copy in cycle %0d", r,
                                        copy_candidate[r][i].violations[0], copy_cycle[i]));
        end
        if (devices[r].violations.size() > 0 && shadow_old_alive) begin
          shadow_old_alive = 0;
          shadow_failure   = $sformatf("rank %0d: %s", r, devices[r].violations[0]);
        end
        devices[r].violations.delete();
        if (!shadow_old_alive && copy_cycle.size() == 0)
          devices[r].violations.push_back({"with no timing set copy point that fits: ",
                                           shadow_failure});
      end
      if (devices[r].violations.size() > 0)
        fail($sformatf("rank %0d: %s", r, devices[r].violations[0]));
    end
  endfunction

  // A device in DRAM reset loses its state, and once the pin rises each rank must get its init
  // program before anything else. Only an obligation's RFMab and an urgent REFab may pre-empt
  // the program, as they may any program. Refresh is held as if disabled while the pin is low
  // or the sequencer is parked, and starts again as after an enable written in the cycle before
  // the first cycle with neither.
  function void dram_reset_edges(bit low, longint cycle);
    if (low && !dram_reset_low) dram_reset_first = cycle;
    if (!low && dram_reset_low && dram_reset_last != LONG_AGO) begin
      dram_reset_end = cycle;
      if (cfg.maintenance) foreach (program_due[r]) program_due[r] = 1;
      if (!parked) foreach (devices[r]) devices[r].release_refresh(cycle);
    end
    dram_reset_low = low;
    if (!low) return;
    dram_reset_last = cycle;
    foreach (devices[r]) begin
      devices[r].dram_reset();
      devices[r].hold_refresh();
    end
  endfunction

  // The sequencer parks at reset and at the end of a DRAM reset through the register, and a
  // cold_start it takes in cycle w ends the park after cycle w + 1. Both are placed by the
  // environment, which follows the pins and the APB writes.
  function void park(longint cycle);
    tmc_tb_log::debug($sformatf("sc %0d: refresh held from the park in cycle %0d", sc, cycle));
    parked    = 1;
    unpark_at = NEVER;
    foreach (devices[r]) devices[r].hold_refresh();
  endfunction

  function void unpark(longint first_cycle);
    if (parked) unpark_at = first_cycle;
  endfunction

  function void program_after_reset(tmc_phy_cmd_t cmd, longint t);
    int r = int'(cmd.rank);
    if (!program_due[r]) return;
    if (cmd.cmd inside {CMD_MRW, CMD_MRR, CMD_MPC}) program_due[r] = 0;
    else if (!preempting(cmd))
      fail($sformatf("%s to rank %0d after the DRAM reset that ended in cycle %0d, before its init program",
                     show(cmd, t), r, dram_reset_end));
  endfunction

  function void execute(tmc_phy_cmd_t cmd, longint t, longint cycle);
    tmc_tb_ddr5_device device = devices[cmd.rank];
    tmc_tb_burst       burst;
    bit                row_hit;
    tmc_cmd_e          kind = cmd.cmd;
    dram_key_t         key;
    device.violations.delete();
    if (dram_reset_low) fail($sformatf("%s while DRAM reset is asserted", show(cmd, t)));
    else if (parked) fail($sformatf("%s while the sequencer is parked", show(cmd, t)));
    program_after_reset(cmd, t);
    if (clk_req && !clk_ack) fail($sformatf("%s during the clock change", show(cmd, t)));
    init_check(cmd, t, cycle);
    if (kind == CMD_ACT && device.refresh_urgent())
      fail($sformatf("%s to a rank at its refresh postponement limit", show(cmd, t)));
    if (!is_column(kind) && !(kind inside {CMD_ACT, CMD_PREPB})) begin
      last_maintenance_cycle = cycle;
      maintenance_repeat(cmd, t, cycle);
    end
    // the debt of the PDE's cycle and of the next one, so a tick in the PDE's cycle counts
    if (kind == CMD_PDE && device.refresh_on && device.debt + (device.tick_now ? 1 : 0) > 0)
      fail($sformatf("%s with the refresh debt of rank %0d at %0d, %0d in the next cycle (last tick in cycle %0d)",
                     show(cmd, t), cmd.rank, device.debt, device.debt + (device.tick_now ? 1 : 0),
                     device.last_tick));
    if (kind == CMD_ACT) batch_act(cmd, cycle);
    if (kind inside {CMD_WR, CMD_WRA}) batch_write(cmd, t, cycle);
    if (kind inside {CMD_RD, CMD_RDA}) begin
      batch_read(device.key_of(cmd), cycle);
      reads_issued_at[cycle].push_back(device.key_of(cmd));
    end
    cadence_command(cmd, t, cycle);
    if (kind == CMD_SRE && obligation[cmd.rank].open)
      fail($sformatf("%s with an Alert obligation open", show(cmd, t)));
    if (kind == CMD_REFAB && obligation[cmd.rank].open && obligation[cmd.rank].reference == 8 * cycle)
      fail($sformatf("%s in the reference cycle of an Alert", show(cmd, t)));
    // prac_en as it stood in the cycle before, which decides for an Alert whose R is this cycle
    if (kind == CMD_RFMAB && prac_on(cycle - 1) && !cfg.prac_cfg.raa_en && !cfg.prac_cfg.ts_en &&
        !obligation[cmd.rank].open)
      fail($sformatf("%s with no Alert obligation open, more than %0d for the last Alert",
                     show(cmd, t), last_rfm_count));
    if (kind == CMD_RFMAB && cfg.prac_cfg.raa_en && !cfg.prac_cfg.ts_en &&
        !obligation[cmd.rank].open && !device.raa_rfm_due(t))
      fail($sformatf(
           "%s with no Alert obligation open and no bank of rank %0d at the initial threshold %0d (highest count %0d)",
           show(cmd, t), cmd.rank, cfg.prac_cfg.raa_imt, device.raa_highest()));
    if (is_column(kind)) key = device.key_of(cmd);
    burst = device.command(cmd, t, row_hit);
    if (shadow_pending) shadow_command(cmd, t, device);
    if (kind inside {CMD_RD, CMD_RDA, CMD_MRR}) data_bus(t + cfg.tim.cl, cmd.rank, 0, show(cmd, t));
    if (kind inside {CMD_WR, CMD_WRA}) begin
      data_bus(t + cfg.tim.cwl, cmd.rank, 1, show(cmd, t));
      if (t < last_rd_command + longint'(cfg.tim.t_rtw))
        fail($sformatf("tRTW: %s is %0d CK after RD", show(cmd, t), t - last_rd_command));
    end
    if (device.violations.size() > 0)
      fail($sformatf("rank %0d timing: %s (%s)", cmd.rank, device.violations[0], show(cmd, t)));
    tmc_tb_log::debug($sformatf("sc %0d %s", sc, show(cmd, t)));
    edge_trigger(cmd, t, cycle);
    last_command_cycle = cycle;
    if (is_column(kind) || kind inside {CMD_ACT, CMD_PREPB}) last_traffic_cycle = cycle;
    if (command_log_on) begin
      command_log.push_back(cmd);
      command_log_ck.push_back(t);
    end
    if (!command_count.exists(kind)) command_count[kind] = 0;
    command_count[kind]++;
    if (coverage != null)
      coverage.sample_command(kind, int'(cmd.phase), is_column(kind) ? 0 : 1, int'(cmd.rank),
                              int'(cmd.bg), int'(cmd.ba), row_hit);
    if (is_column(kind)) begin
      if (row_hit) row_hits++;
      else row_misses++;
    end

    case (kind)
      CMD_RD, CMD_RDA, CMD_MRR: begin
        schedule_read(burst, t, cycle);
        if (kind != CMD_MRR) begin
          last_rd_command = t;
          scoreboard.dram_read(sc, key, t);
        end
      end
      CMD_WR, CMD_WRA: begin
        write_window_t window;
        window.first_ui = 2 * (t + cfg.tim.cwl + cfg.phy_wr_off);
        window.burst    = burst;
        window.received = 0;
        window.beats    = '0;
        window.key      = key;
        write_windows.push_back(window);
        scoreboard.dram_write(sc, key, t);
      end
      CMD_ACT: begin
        abo_act(int'(cmd.rank), t);
        if (act_log_on) begin
          tmc_daddr_t addr = '0;
          addr.rank = cmd.rank;
          addr.bg   = cmd.bg;
          addr.ba   = cmd.ba;
          addr.row  = cmd.row;
          act_log.push_back(t);
          act_log_row.push_back(tmc_tb_config::key_of(addr));
        end
      end
      CMD_RFMAB: begin
        own_alert[cmd.rank] = 0;
        rfm_times.push_back(t);
        abo_rfm(int'(cmd.rank), t);
        abo_busy(int'(cmd.rank), t, cfg.tim.t_rfm);
      end
      CMD_REFAB: begin
        abo_busy(int'(cmd.rank), t, cfg.tim.t_rfc);
        ref_times.push_back(t);
      end
      CMD_REFSB: ref_times.push_back(t);
      default:   ;
    endcase
    if (coverage != null && kind inside {CMD_REFAB, CMD_REFSB} && device.refresh_on)
      coverage.sample_refresh(device.debt, kind == CMD_REFSB,
                              device.hot, device.pullin_limit(), device.postpone_limit());
    if (coverage != null) coverage.sample_power(kind, int'(cmd.rank));
    if (coverage != null && cfg.ecc_en && kind inside {CMD_RD, CMD_RDA}) begin
      int             device_index;
      tb_ecc_result_e result = ecc.classify(burst.data, cfg.dev_x8, device_index);
      coverage.sample_ecc(cfg.dev_x8, result, device_index);
    end
  endfunction

  // data bursts never overlap, and bursts of different ranks keep tRTRS apart
  function void data_bus(longint start, int rank, bit write, string what);
    bus_use_t entry;
    foreach (bus_recent[i]) begin
      bus_use_t other = bus_recent[i];
      longint   gap = other.rank != rank ? cfg.tim.t_rtrs : 0;
      if (start >= other.start) begin
        if (start < other.start + 8 + gap)
          fail($sformatf(
               "data bus: %s starts at CK %0d, %0d CK after a %0s burst of rank %0d",
               what,
               start,
               start - other.start,
               other.write ? "write" : "read",
               other.rank
               ));
      end else if (start + 8 + gap > other.start)
        fail($sformatf(
             "data bus: %s at CK %0d overlaps a later burst at CK %0d", what, start, other.start));
    end
    entry.start = start;
    entry.rank  = rank;
    entry.write = write;
    bus_recent.push_back(entry);
    if (bus_recent.size() > 6) void'(bus_recent.pop_front());
    bus_starts.push_back(start);
  endfunction

  // A PHY returns bursts in issue order, so holding one read back delays every later one too.
  function void schedule_read(tmc_tb_burst burst, longint t, longint cycle);
    longint first = 2 * (t + cfg.tim.cl + cfg.phy_rd_lat);
    if (reads_issued == delay_read_index) begin
      longint last_cycle = (first + 15) / 16;
      scoreboard.fence_expected(sc, last_cycle + cfg.rd_window + 1);
      read_shift = 16 * delay_cycles;
      tmc_tb_log::info(
        $sformatf("subchannel %0d: read at CK %0d held back by %0d cycles", sc, t, delay_cycles));
    end
    reads_issued++;
    first += read_shift;
    for (int k = 0; k < NUM_UI; k++) begin
      read_ui_t item;
      item.burst = burst;
      item.beat  = k;
      if (read_schedule.exists(first + k))
        fail($sformatf("read UI time %0d used twice", first + k));
      read_schedule[first+k] = item;
    end
  endfunction

  function void take_write_data(tb_dut_out_t o, longint cycle);
    for (int u = 0; u < NUM_UI; u++) begin
      longint t = 16 * cycle + u;
      if (!o.phy_wdata_en[sc][u]) continue;
      if (write_windows.size() == 0 || t < write_windows[0].first_ui)
        fail($sformatf("write data enable at UI time %0d with no write due", t));
      if (t - write_windows[0].first_ui != write_windows[0].received)
        fail($sformatf("write UI %0d missing before UI time %0d", write_windows[0].received, t));
      write_windows[0].beats[write_windows[0].received] = o.phy_wdata[sc][u];
      write_windows[0].received++;
      if (write_windows[0].received == NUM_UI) begin
        complete_write(write_windows[0]);
        void'(write_windows.pop_front());
      end
    end
    if (write_windows.size() > 0 &&
        write_windows[0].first_ui + write_windows[0].received < 16 * (cycle + 1))
      fail($sformatf(
           "write UI %0d not driven at UI time %0d",
           write_windows[0].received,
           write_windows[0].first_ui + write_windows[0].received
           ));
  endfunction

  // check symbols of every written burst are right, zero with ECC off, or the poison pattern
  function void complete_write(write_window_t window);
    byte unsigned difference [NUM_CW][2];
    bit           clean = 1;
    bit           poison = 1;
    window.burst.data   = window.beats;
    window.burst.filled = 1;
    scoreboard.trace_dram(sc, window.key, $sformatf(
                          "DRAM write data %0h", ecc.data_of(window.beats, cfg.dev_x8)));
    if (!cfg.ecc_en) begin
      for (int k = 0; k < NUM_UI; k++)
      if (window.beats[k][39:32] != 0)
        fail($sformatf("check lanes not zero with ECC off, key %0h", window.key));
      return;
    end
    ecc.check_difference(window.beats, cfg.dev_x8, difference);
    for (int k = 0; k < NUM_CW; k++) begin
      if (difference[k][0] != 0 || difference[k][1] != 0) clean = 0;
      if (difference[k][0] != difference[0][0] || difference[k][1] != difference[0][1]) poison = 0;
    end
    if (clean) return;
    if (poison && scoreboard.poison_allowed(sc, window.key)) return;
    fail($sformatf(
         "written burst at key %0h has wrong check symbols (codeword 0 differs by %02h %02h)",
         window.key,
         difference[0][0],
         difference[0][1]
         ));
  endfunction

  // inputs of the next cycle
  function void drive(longint cycle, bit next_reset, ref tb_dut_in_t i);
    bit alert = 0;
    for (int u = 0; u < NUM_UI; u++) begin
      longint t = 16 * cycle + u;
      i.phy_rdata[sc][u]       = '0;
      i.phy_rdata_valid[sc][u] = 0;
      if (read_schedule.exists(t)) begin
        read_ui_t item = read_schedule[t];
        if (!item.burst.filled)
          fail($sformatf("read returns a burst whose write data never arrived, UI time %0d", t));
        i.phy_rdata[sc][u]       = item.burst.data[item.beat];
        i.phy_rdata_valid[sc][u] = 1;
        read_schedule.delete(t);
      end
    end
    if (next_reset) begin
      i.phy_rdata_valid[sc] = '0;
      read_schedule.delete();
    end

    // Alert pin through the PHY latency, with random pulses of 2 to 8 cycles from the PHY
    for (int r = 0; r < cfg.ranks; r++) alert |= devices[r].alert;
    alert_pipe.push_back(alert);
    while (alert_pipe.size() > cfg.alert_latency + 1) void'(alert_pipe.pop_front());
    if (cfg.random_alert > 0 && cycle >= random_alert_until + 4 &&
        $urandom_range(0, 999_999) < cfg.random_alert)
      random_alert_until = cycle + $urandom_range(2, 8);
    if (cycle >= random_alert_until + 4 && corner_alert(cycle))
      random_alert_until = cycle + 2;
    if (cycle == edge_cycle) begin
      random_alert_until = cycle + 4;
      edge_driven        = cycle;
      if (edge_event == "QUIET") begin
        edge_armed = 0;
        tmc_tb_log::info($sformatf(
                         "subchannel %0d: own Alert of rank %0d in cycle %0d, quiet time from CK %0d",
                         sc, edge_rank, cycle, edge_cause));
      end
      if (edge_quiet) begin
        own_alert[edge_rank]    = 1;
        own_alert_ck[edge_rank] = 8 * cycle;
      end
    end
    i.phy_alert[sc] = (alert_pipe.size() > cfg.alert_latency ? alert_pipe[0] : 1'b0) ||
      cycle < random_alert_until;
    if (next_reset) i.phy_alert[sc] = 0;
    alert_driven[cycle] = i.phy_alert[sc];
    if (i.phy_alert[sc] && !(alert_driven.exists(cycle - 1) && alert_driven[cycle-1])) begin
      pending_reference.push_back(cycle + 2);
      alerts_seen++;
    end
    if (alert_driven.exists(cycle - 64)) alert_driven.delete(cycle - 64);

    i.temp_high[sc]       = cfg.temp_high[sc];
    temp_driven[cycle]    = cfg.temp_high[sc];
    if (temp_driven.exists(cycle - 4)) temp_driven.delete(cycle - 4);
    clk_ack               = clk_req && cycle >= clk_ack_at && !next_reset;
    i.phy_clk_chg_ack[sc] = clk_ack;
  endfunction

  // Alerts aimed at the corner cases: during an RFMab sequence, inside tRFC or tRFCsb
  function bit corner_alert(longint cycle);
    for (int r = 0; r < cfg.ranks; r++) begin
      if (cfg.alert_in_sequence > 0 && obligation[r].open && obligation[r].first_done &&
          !obligation[r].sequence_started && $urandom_range(0, 99) < cfg.alert_in_sequence)
        return 1;
      if (cfg.alert_in_refresh && $urandom_range(0, 15) == 0 &&
          ((devices[r].busy_name == "tRFC" && 8 * cycle + 40 < devices[r].busy_until &&
            8 * cycle > devices[r].busy_start) || devices[r].in_refsb(8 * cycle + 24)))
        return 1;
    end
    return 0;
  endfunction

  // The request must find every rank in self-refresh, quiet and without an obligation.
  function void clock_change(bit request, longint cycle);
    if (request && !clk_req) begin
      if (coverage != null) coverage.sample_clock_change();
      clk_req       = 1;
      clk_req_cycle = cycle;
      clk_ack_at    = cycle + cfg.clk_ack_delay;
      for (int r = 0; r < cfg.ranks; r++) begin
        if (devices[r].power != tmc_tb_ddr5_device::POWER_SELF_REFRESH)
          fail($sformatf("clock-change request in cycle %0d with rank %0d awake", cycle, r));
        if (obligation[r].open)
          fail($sformatf("clock-change request in cycle %0d with an obligation on rank %0d",
                         cycle, r));
        if (8 * cycle < devices[r].quiet_end())
          fail($sformatf("clock-change request at CK %0d inside the alert quiet time of rank %0d",
                         8 * cycle, r));
      end
    end
    if (!request && clk_req) begin
      if (!clk_ack) fail($sformatf("clock-change request dropped in cycle %0d before its ack", cycle));
      clk_req    = 0;
      clk_ack_at = NEVER;
    end
  endfunction

  // PRAC_CTRL as the manager sees it: a write applies from the cycle after its access phase,
  // and an Alert takes prac_en, act_limit and rfm_count as they stand in the cycle after its
  // edge (R - 1). A later write replaces whatever an earlier one set from the same cycle on.
  // Eight writes span more cycles than any lookup goes back.
  function void set_prac(tmc_prac_cfg_t regs, longint from);
    while (prac_from.size() > 0 && prac_from[prac_from.size()-1] >= from) begin
      void'(prac_from.pop_back());
      void'(prac_applied.pop_back());
    end
    prac_applied.push_back(regs);
    prac_from.push_back(from);
    while (prac_from.size() > 8) begin
      void'(prac_from.pop_front());
      void'(prac_applied.pop_front());
    end
  endfunction

  // PRAC_CTRL at reset until the first write
  function tmc_prac_cfg_t prac_at(longint cycle);
    tmc_prac_cfg_t regs = '0;
    regs.rfm_count = 3'd1;
    foreach (prac_from[i]) if (prac_from[i] <= cycle) regs = prac_applied[i];
    return regs;
  endfunction

  function bit prac_on(longint cycle);
    return prac_at(cycle).prac_en;
  endfunction

  static function int rfm_count_of(tmc_prac_cfg_t regs);
    return regs.rfm_count inside {3'd1, 3'd2, 3'd4} ? int'(regs.rfm_count) : 4;
  endfunction

  // ABO window per rank, with the busy-time rule. An Alert during an open obligation reloads
  // it in full.
  function void open_obligations(longint reference_cycle);
    longint        reference_ck = 8 * reference_cycle;
    bit            asleep = 1;
    tmc_prac_cfg_t regs = prac_at(reference_cycle - 1);
    for (int r = 0; r < cfg.ranks; r++) begin
      tmc_tb_ddr5_device device = devices[r];
      if (device.power != tmc_tb_ddr5_device::POWER_SELF_REFRESH) asleep = 0;
      else alerts_some_asleep++;
      if (device.power == tmc_tb_ddr5_device::POWER_DOWN) alerts_in_power_down++;
      if (device.refresh_urgent()) alerts_at_limit++;
      if (obligation[r].open && obligation[r].first_done) alerts_in_sequence++;
      if (reference_ck >= device.busy_start && reference_ck < device.busy_until && device.busy_name == "tRFC")
        alerts_in_rfc++;
      if (device.in_refsb(reference_ck)) alerts_in_rfcsb++;
      if (device.power != tmc_tb_ddr5_device::POWER_SELF_REFRESH && device.in_xs(reference_ck))
        alerts_in_xs++;
      if (coverage != null)
        coverage.sample_alert(obligation[r].open ? obligation[r].acts : 0,
                              obligation[r].open && obligation[r].first_done,
                              reference_ck >= device.busy_start && reference_ck < device.busy_until
                              && device.busy_name == "tRFC", device.in_refsb(reference_ck),
                              device.refresh_urgent(), int'(device.power),
                              int'(regs.act_limit), clk_req);
    end
    if (asleep) alerts_all_asleep++;

    // quiet rule: a rank's own Alert must be seen before it sleeps
    for (int r = 0; r < cfg.ranks; r++)
    if (devices[r].power == tmc_tb_ddr5_device::POWER_SELF_REFRESH &&
        (own_alert[r] || devices[r].alert))
      fail($sformatf(
           "rank %0d entered self-refresh at CK %0d before its own Alert (on the pin at CK %0d, reference CK %0d) was seen",
           r,
           devices[r].last_pde,
           own_alert[r] ? own_alert_ck[r] : 8 * (reference_cycle - 2),
           reference_ck
           ));
    for (int r = 0; r < cfg.ranks; r++) begin
      tmc_tb_ddr5_device device = devices[r];
      abo_window_t       window;
      if (device.power == tmc_tb_ddr5_device::POWER_SELF_REFRESH || !regs.prac_en) continue;
      window.reference = 8 * reference_cycle;
      window.start     = device.window_start(8 * reference_cycle);
      window.deadline  = window.start + cfg.tim.t_abo;
      window.acts      = 0;
      window.limit     = int'(regs.act_limit);
      window.first_rfm = NEVER;
      last_rfm_count   = rfm_count_of(regs);
      abo_windows[r].push_back(window);
      if (obligation[r].open && obligation[r].first_done) obligation[r].sequence_started = 1;
      if (!obligation[r].open) begin
        obligation[r].first_done       = 0;
        obligation[r].sequence_started = 0;
      end
      obligation[r].open      = 1;
      obligation[r].reference = window.reference;
      obligation[r].acts      = 0;
      obligation[r].rfm_left  = rfm_count_of(regs);
      tmc_tb_log::debug($sformatf(
                        "subchannel %0d rank %0d: Alert window from CK %0d to %0d, limit %0d, %0d RFMab",
                        sc,
                        r,
                        window.start,
                        window.deadline,
                        window.limit,
                        obligation[r].rfm_left
                        ));
    end
  endfunction

  // A REFab or RFMab on the reference CK itself still postpones the window. An SRX there
  // cannot, because its rank was in self-refresh at the reference CK and got no window.
  function void abo_busy(int rank, longint t, longint busy);
    foreach (abo_windows[rank][i])
    if (t == abo_windows[rank][i].reference && abo_windows[rank][i].acts == 0) begin
      abo_windows[rank][i].start    = t + busy;
      abo_windows[rank][i].deadline = t + busy + cfg.tim.t_abo;
    end
  endfunction

  // Every window still waiting for the rank's first RFMab counts the ACT on its own, and a
  // rank whose sequence has started takes none until the reloaded count is served.
  function void abo_act(int rank, longint t);
    if (!obligation[rank].open) return;
    if (obligation[rank].first_done)
      fail($sformatf("rank %0d: ACT at CK %0d between RFMab of one Alert, %0d RFMab still owed",
                     rank, t, obligation[rank].rfm_left));
    foreach (abo_windows[rank][i]) begin
      if (t < abo_windows[rank][i].start) continue;
      abo_windows[rank][i].acts++;
      if (abo_windows[rank][i].acts > worst_acts) worst_acts = abo_windows[rank][i].acts;
      if (abo_windows[rank][i].acts > abo_windows[rank][i].limit)
        fail($sformatf(
             "rank %0d: ACT %0d after the Alert with reference CK %0d (window from CK %0d), limit %0d",
             rank,
             abo_windows[rank][i].acts,
             abo_windows[rank][i].reference,
             abo_windows[rank][i].start,
             abo_windows[rank][i].limit
             ));
    end
    obligation[rank].acts = abo_windows[rank].size() > 0 ?
        abo_windows[rank][abo_windows[rank].size()-1].acts : 0;
  endfunction

  // The rank's first RFMab closes every window that is open by then, each against its own
  // deadline.
  function void abo_rfm(int rank, longint t);
    if (!obligation[rank].open) return;
    foreach (abo_windows[rank][i]) begin
      abo_window_t window = abo_windows[rank][i];
      if (t > window.deadline)
        fail($sformatf("rank %0d: first RFMab at CK %0d, deadline %0d of the Alert with reference CK %0d",
                       rank, t, window.deadline, window.reference));
      if (t - window.start > worst_first_rfm) worst_first_rfm = t - window.start;
      if (t - window.reference > worst_from_reference)
        worst_from_reference = t - window.reference;
      window.first_rfm = t;
      if (act_log_on) abo_closed.push_back(window);
    end
    abo_windows[rank].delete();
    obligation[rank].first_done = 1;
    obligation[rank].rfm_left--;
    if (obligation[rank].rfm_left == 0) begin
      obligation[rank].open             = 0;
      obligation[rank].first_done       = 0;
      obligation[rank].sequence_started = 0;
      obligations_met++;
    end
  endfunction

  function void check_obligations(longint cycle);
    for (int r = 0; r < cfg.ranks; r++)
    foreach (abo_windows[r][i])
    if (8 * cycle + 7 > abo_windows[r][i].deadline)
      fail($sformatf("rank %0d: no RFMab by CK %0d after the Alert with reference CK %0d", r,
                     abo_windows[r][i].deadline, abo_windows[r][i].reference));
  endfunction

  // a PRAC_CTRL write as it applies from cycle from, with PRAC_TS as last written
  function void set_cadence(tmc_prac_cfg_t regs, longint from);
    cadence_written  = regs;
    cadence_write_at = from;
  endfunction

  function int cadence_gap();
    int gap = (int'(cfg.tim.t_rfm) + 7) / 8;
    return gap > 3 ? gap : 3;
  endfunction

  function bit cadence_window(longint cycle);
    return cadence_regs.ts_en && cycle >= cadence_open && cycle <= cadence_close;
  endfunction

  // Register changes, then the window of the next point. A point takes its RFMab count, REF
  // spacing and tRFM in cycle P - 3, and the period and lead of the point after it.
  function void cadence_step(longint cycle);
    if (cycle >= cadence_write_at) begin
      bit was_on = cadence_regs.ts_en;
      cadence_regs     = cadence_written;
      cadence_write_at = NEVER;
      if (cadence_regs.ts_en && !was_on) begin
        cadence_entry     = cycle;
        cadence_index     = 1;
        cadence_since_ref = 0;
        cadence_next      = cycle + longint'(cadence_regs.ts_period) + 2;
        cadence_lead      = longint'(cadence_regs.ts_lead);
        tmc_tb_log::info($sformatf("subchannel %0d: timing-safe mode from cycle %0d, first point %0d",
                                   sc, cycle, cadence_next));
      end
      if (!cadence_regs.ts_en && was_on) begin
        cadence_due.delete();
        foreach (cadence_ref_by[r]) cadence_ref_by[r] = NEVER;
        if (cadence_close > cycle) cadence_close = cycle;
      end
    end
    if (!cadence_regs.ts_en) return;

    // window open, to its end with the present count until the point takes its own
    if (cycle == cadence_next - cadence_lead) begin
      cadence_point       = cadence_next;
      cadence_point_index = cadence_index;
      cadence_open        = cycle;
      cadence_close       = cadence_point + cadence_count() * cadence_gap() + 2;
      cadence_moved       = 0;
      cadence_points++;
    end

    if (cycle == cadence_next - 3) begin
      int count = cadence_count();
      int every = cadence_regs.ts_ref_every == 0 ? 1 : int'(cadence_regs.ts_ref_every);
      int gap = cadence_gap();
      bit refresh;
      cadence_since_ref++;
      refresh = cadence_since_ref >= every;
      if (refresh) cadence_since_ref = 0;
      cadence_close = cadence_next + count * gap + 2;
      for (int r = 0; r < cfg.ranks; r++) begin
        cadence_slot_t slot;
        slot.rank         = r;
        cadence_asleep[r] = devices[r].power == tmc_tb_ddr5_device::POWER_SELF_REFRESH;
        if (cadence_asleep[r]) continue;
        for (int j = 0; j < count; j++) begin
          slot.kind = CMD_RFMAB;
          slot.ck   = 8 * (cadence_next + j * gap + r);
          cadence_due.push_back(slot);
        end
        if (refresh) begin
          slot.kind = CMD_REFAB;
          slot.ck   = 8 * (cadence_next + count * gap + r);
          cadence_due.push_back(slot);
        end
      end
      cadence_next += longint'(cadence_regs.ts_period);
      cadence_lead = longint'(cadence_regs.ts_lead);
      cadence_index++;
    end

    if (cadence_window(cycle) && !cadence_moved && obligations_open()) begin
      cadence_moved = 1;
      cadence_points_moved++;
    end
  endfunction

  function int cadence_count();
    return cadence_regs.rfm_count inside {3'd1, 3'd2, 3'd4} ? int'(cadence_regs.rfm_count) : 4;
  endfunction

  // window rules and the cadence commands of one command
  function void cadence_command(tmc_phy_cmd_t cmd, longint t, longint cycle);
    tmc_cmd_e kind = cmd.cmd;
    int       r = int'(cmd.rank);
    if (cadence_window(cycle)) begin
      string where = $sformatf("inside the cadence window of point %0d at cycle %0d (cycles %0d to %0d)",
                               cadence_point_index, cadence_point, cadence_open, cadence_close);
      if (kind inside {CMD_ACT, CMD_RD, CMD_RDA, CMD_WR, CMD_WRA, CMD_PDE, CMD_SRE, CMD_MRW,
                       CMD_MRR, CMD_MPC})
        fail($sformatf("%s %s", show(cmd, t), where));
    end
    if (!cadence_regs.ts_en || cycle < cadence_entry + 4) return;
    if (kind == CMD_REFSB) fail($sformatf("%s in timing-safe mode", show(cmd, t)));
    if (!(kind inside {CMD_RFMAB, CMD_REFAB})) return;
    if (cadence_window(cycle) && cadence_asleep[r]) return;

    foreach (cadence_due[i])
    if (cadence_due[i].kind == kind && cadence_due[i].rank == r && cadence_due[i].ck == t) begin
      cadence_due.delete(i);
      return;
    end
    if (kind == CMD_REFAB && cadence_ref_by[r] != NEVER) begin
      cadence_ref_by[r] = NEVER;
      return;
    end
    if (cadence_moved) begin
      foreach (cadence_due[i])
      if (cadence_due[i].kind == kind && cadence_due[i].rank == r) begin
        cadence_due.delete(i);
        return;
      end
    end
    if (kind == CMD_RFMAB && obligation[r].open) return;
    if (cadence_moved && kind == CMD_RFMAB) return;
    if (kind == CMD_REFAB && !cadence_window(cycle)) return;
    fail($sformatf("%s is no cadence command of rank %0d (point %0d at cycle %0d)", show(cmd, t),
                   r, cadence_point_index, cadence_point));
  endfunction

  // Commands not on the slots at their CK. A rank in self-refresh has no slots.
  function void cadence_finish(longint cycle);
    for (int i = cadence_due.size() - 1; i >= 0; i--) begin
      cadence_slot_t slot = cadence_due[i];
      if (slot.ck >= 8 * (cycle + 1)) continue;
      cadence_due.delete(i);
      if (devices[slot.rank].power == tmc_tb_ddr5_device::POWER_SELF_REFRESH || dram_reset_low ||
          parked)
        continue;
      if (cadence_moved) begin
        if (slot.kind == CMD_REFAB) begin
          cadence_ref_by[slot.rank]    = cadence_next - longint'(cadence_regs.ts_lead);
          cadence_ref_point[slot.rank] = cadence_point_index;
        end
        continue;
      end
      fail($sformatf("cadence %s of point %0d (cycle %0d) to rank %0d not on the slots at CK %0d",
                     slot.kind == CMD_RFMAB ? "RFMab" : "REFab", cadence_point_index,
                     cadence_point, slot.rank, slot.ck));
    end
    for (int r = 0; r < cfg.ranks; r++)
    if (cycle >= cadence_ref_by[r]) begin
      fail($sformatf("rank %0d: no REFab for cadence point %0d by cycle %0d, the next window",
                     r, cadence_ref_point[r], cadence_ref_by[r]));
      cadence_ref_by[r] = NEVER;
    end
  endfunction

  // Same code, rank and fields, with the phase left out
  function void maintenance_repeat(tmc_phy_cmd_t cmd, longint t, longint cycle);
    tmc_phy_cmd_t same = cmd;
    same.phase = '0;
    while (maintenance_recent_cycle.size() > 0 && maintenance_recent_cycle[0] < cycle - 2) begin
      void'(maintenance_recent.pop_front());
      void'(maintenance_recent_cycle.pop_front());
    end
    foreach (maintenance_recent[i])
    if (maintenance_recent[i] == same && maintenance_recent_cycle[i] < cycle)
      fail($sformatf("%s repeated %0d cycles after the same command to the rank", show(cmd, t),
                     cycle - maintenance_recent_cycle[i]));
    maintenance_recent.push_back(same);
    maintenance_recent_cycle.push_back(cycle);
  endfunction

  // Write batches as the ports show them. A run is the WR commands of the subchannel between
  // two RD of host reads. A batch can also start inside a run, so the run is split wherever a
  // start may lie: at an RD that may serve a host read, at an ACT for a waiting read (the
  // batch may have given way to it and started again), and after BATCH_GAP cycles with no WR
  // (a read batch that has issued no column command gives way after 16 cycles, and a fill
  // read between does not show whether one ran). The WR count against BATCH.max and the fall
  // to the low watermark start again at each split. The low watermark is checked only while
  // every start that the run allows was by watermark, that is with no write past the age cap
  // and a read ready in every cycle from BATCH_START_MARGIN cycles before the split up to the
  // WR after it. The margin covers the pick of the command that the split follows.
  // A run is held to BATCH.max only while a read is known to be queued and no write can be past
  // the age cap. A read is taken as queued once BATCH_READ_MARGIN cycles have passed since its
  // AR while its port holds fewer read lines than its reorder quota. The queue count lies
  // between the lines answered with B and the lines accepted at AW, less the WR issued.
  localparam int BATCH_GAP = 16;
  localparam int BATCH_READ_MARGIN = 32;
  localparam int BATCH_START_MARGIN = 4;
  localparam int PORT_LINE_QUOTA = 32;

  function bit read_queued(dram_key_t key, longint accepted_by);
    for (int i = 0; i < scoreboard.host_reads[sc][key].size(); i++) begin
      longint uid = scoreboard.host_reads[sc][key][i];
      if (scoreboard.read_accept_cycle.exists(uid) && scoreboard.read_port.exists(uid) &&
          scoreboard.read_accept_cycle[uid] <= accepted_by &&
          scoreboard.port_read_lines[scoreboard.read_port[uid]] < PORT_LINE_QUOTA)
        return 1;
    end
    return 0;
  endfunction

  function bit read_waiting(longint accepted_by);
    dram_key_t key;
    if (!scoreboard.host_reads.exists(sc) || !scoreboard.host_reads[sc].first(key)) return 0;
    do if (read_queued(key, accepted_by)) return 1; while (scoreboard.host_reads[sc].next(key));
    return 0;
  endfunction

  function bit write_past_age_cap(longint cycle);
    dram_key_t key;
    if (!scoreboard.host_write_cycles.exists(sc) || !scoreboard.host_write_cycles[sc].first(key))
      return 0;
    do
      if (scoreboard.host_write_cycles[sc][key].size() > 0 &&
          cycle - scoreboard.host_write_cycles[sc][key][0] >= longint'(cfg.age_cap))
        return 1;
    while (scoreboard.host_write_cycles[sc].next(key));
    return 0;
  endfunction

  // Waiting row-hit reads whose column command every timing allows within two cycles, from
  // the commands of the cycles before. A batch cannot give way to writes, or start again after
  // giving way, while such a read waits. A read whose RD is on the slots in the next cycle may
  // already have left the queue, so a cycle counts as ready only through a read whose line
  // gets no RD in that cycle or the next.
  function void batch_observe(longint cycle);
    dram_key_t keys[$];
    ready_keys(cycle, keys);
    ready_reads[cycle] = keys;
    ready_settle(cycle - 2);
    foreach (ready_reads[c]) if (c < cycle - 2) ready_reads.delete(c);
    foreach (reads_issued_at[c]) if (c < cycle - 2) reads_issued_at.delete(c);
  endfunction

  // Once the RD of cycles c and c + 1 are known
  function void ready_settle(longint c);
    if (!ready_reads.exists(c)) return;
    foreach (ready_reads[c][i]) begin
      bit issued = 0;
      for (longint k = c; k <= c + 1; k++)
      if (reads_issued_at.exists(k)) foreach (reads_issued_at[k][j])
        if (reads_issued_at[k][j] == ready_reads[c][i]) issued = 1;
      if (!issued) return;
    end
    if (read_unready_last == NEVER || read_unready_last < c) read_unready_last = c;
  endfunction

  function void ready_keys(longint cycle, ref dram_key_t keys[$]);
    longint    limit = 8 * cycle + 16;
    longint    rcd = longint'(cfg.tim.t_rcd);
    longint    ccd_l = longint'(cfg.tim.t_ccd_l);
    longint    ccd_s = longint'(cfg.tim.t_ccd_s);
    longint    wtr_l = longint'(cfg.tim.cwl) + 8 + longint'(cfg.tim.t_wtr_l);
    longint    wtr_s = longint'(cfg.tim.cwl) + 8 + longint'(cfg.tim.t_wtr_s);
    dram_key_t key;
    if (!scoreboard.host_reads.exists(sc) || !scoreboard.host_reads[sc].first(key)) return;
    do begin
      tmc_daddr_t        addr;
      tmc_tb_ddr5_device device;
      int                b;
      int                g;
      addr   = tmc_daddr_t'(key);
      device = devices[addr.rank];
      g      = int'(addr.bg);
      b      = g * 4 + int'(addr.ba);
      if (device.open[b] && device.open_row[b] == int'(addr.row) && !obligation[addr.rank].open &&
          device.power == tmc_tb_ddr5_device::POWER_ACTIVE && device.bank_act[b] + rcd <= limit &&
          device.group_rd[g] + ccd_l <= limit && device.last_rd + ccd_s <= limit &&
          device.group_wr[g] + wtr_l <= limit && device.last_wr + wtr_s <= limit &&
          read_queued(key, cycle - BATCH_READ_MARGIN))
        keys.push_back(key);
    end while (scoreboard.host_reads[sc].next(key));
  endfunction

  function void batch_split_at(longint cycle);
    if (batch_split == NEVER) batch_split = cycle;
  endfunction

  // an ACT to the row of any read still waiting
  function void batch_act(tmc_phy_cmd_t cmd, longint cycle);
    dram_key_t key;
    if (!scoreboard.host_reads.exists(sc) || !scoreboard.host_reads[sc].first(key)) return;
    do begin
      tmc_daddr_t addr = tmc_daddr_t'(key);
      if (addr.rank == cmd.rank && addr.bg == cmd.bg && addr.ba == cmd.ba && addr.row == cmd.row)
        batch_split_at(cycle);
    end while (scoreboard.host_reads[sc].next(key));
  endfunction

  // The fill read of a partial write serves the write queue and keeps a run going. Where a
  // host read waits for the same line, the ports do not show which of the two an RD serves,
  // and the scoreboard takes the first RD for the host read. So every RD of that line up to
  // its WR may be either.
  function void batch_read(dram_key_t key, longint cycle);
    bit partial = scoreboard.partial_pending[sc].exists(key);
    bit waiting = scoreboard.host_reads[sc].exists(key) && scoreboard.host_reads[sc][key].size() > 0;
    if (partial && !waiting && !fill_unsure.exists(key)) return;
    if (partial) begin
      fill_unsure[key] = 1;
      batch_split_at(cycle);
    end else batch_host_read = cycle;
  endfunction

  // Called before the device model takes the WR, so that its timings still show the reads.
  function void batch_write(tmc_phy_cmd_t cmd, longint t, longint cycle);
    longint queued_most;
    longint queued_least;
    longint split = batch_split;
    bit     held;
    bit     by_watermark;
    int     window = (int'(cfg.tim.t_rcd) + 7) / 8 + 6;
    if (batch_host_read != NEVER) split = batch_host_read;
    else if (cycle - batch_last_write >= BATCH_GAP) split = batch_last_write;
    held = split == NEVER && !cfg.ras_cfg.scrub_en && !write_past_age_cap(cycle) &&
        read_waiting(batch_last_write - BATCH_READ_MARGIN);
    if (split != NEVER) begin
      ready_settle(cycle - 2);
      ready_settle(cycle - 1);
      queued_least      = scoreboard.host_writes_answered[sc] - writes_issued;
      by_watermark      = !cfg.ras_cfg.scrub_en && !scoreboard.host_merge_seen[sc] &&
          !write_past_age_cap(cycle) && queued_least > cfg.wq_lwm &&
          read_unready_last < cycle - window - 1 && read_unready_last < split - BATCH_START_MARGIN;
      batch_low_armed   = by_watermark && (batch_host_read != NEVER || batch_low_armed);
      batch_low_reached = 0;
      batch_writes      = 0;
    end else if (held && batch_low_reached)
      fail($sformatf("%s in a write batch after the write queue fell to the low watermark %0d",
                     show(cmd, t), cfg.wq_lwm));
    batch_split     = NEVER;
    batch_host_read = NEVER;
    fill_unsure.delete(devices[cmd.rank].key_of(cmd));
    batch_writes++;
    writes_issued++;
    if (held) batch_checked++;
    if (batch_writes > batch_longest) batch_longest = batch_writes;
    if (held && cfg.max_batch > 0 && batch_writes > cfg.max_batch)
      fail($sformatf("%s is WR %0d of one write batch, BATCH.max %0d", show(cmd, t),
                     batch_writes, cfg.max_batch));
    queued_most = scoreboard.host_writes_in[sc] - writes_issued;
    if (queued_most <= 0) scoreboard.host_merge_seen[sc] = 0;
    if (batch_low_armed && !batch_low_reached && queued_most <= cfg.wq_lwm) begin
      batch_low_reached = 1;
      batch_low_ends++;
    end
    batch_last_write = cycle;
  endfunction

  function bit obligations_open();
    for (int r = 0; r < cfg.ranks; r++) if (obligation[r].open) return 1;
    return 0;
  endfunction

  function bit idle();
    return write_windows.size() == 0 && read_schedule.size() == 0;
  endfunction

  function void inject(dram_key_t key, burst_t error);
    devices[key[$bits(dram_key_t)-1]].corrupt(key, error);
  endfunction

  function burst_t stored(dram_key_t key);
    return devices[key[$bits(dram_key_t)-1]].read_burst(key).data;
  endfunction

  function bit holds(dram_key_t key);
    tmc_tb_ddr5_device device = devices[key[$bits(dram_key_t)-1]];
    return device.storage.exists(key) && device.storage[key].filled;
  endfunction
endclass
