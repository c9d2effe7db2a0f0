// Command statistics of a test: activations per column command, wasted precharges, turnarounds
// and the cause of every idle data-bus CK
class tmc_tb_cmd_stats;
  typedef enum int {
    IDLE_TURNAROUND,
    IDLE_NO_CANDIDATE,
    IDLE_STAGE3,
    IDLE_FORWARD,
    IDLE_MAINTENANCE,
    IDLE_REFRESH,
    IDLE_QUEUE_EMPTY,
    IDLE_INSERT_LIMIT,
    IDLE_PHASE
  } idle_cause_e;

  localparam int NUM_CAUSES = int'(IDLE_PHASE) + 1;

  // Cause of a cycle in which tFAW and tRRD_S would allow an ACT and none issued. The gate
  // causes follow the order of tb_act_gate_e.
  typedef enum int {
    ACT_REFRESH,
    ACT_PRECHARGE,
    ACT_NO_MISS,
    ACT_OPEN_BANK,
    ACT_TIMING_RP,
    ACT_TIMING_RC,
    ACT_TIMING_RRD_L,
    ACT_TIMING_OTHER,
    ACT_GATE_REFRESH,
    ACT_GATE_PRAC,
    ACT_GATE_PORT,
    ACT_GATE_CAP_CURRENT,
    ACT_GATE_CAP_NEXT,
    ACT_GATE_RECHECK,
    ACT_NO_CANDIDATE,
    ACT_PICK_PRECHARGE,
    ACT_S3_SAME_BANK,
    ACT_S3_GATE,
    ACT_S3_RP,
    ACT_S3_RC,
    ACT_S3_RRD_L,
    ACT_S3_TIMING,
    ACT_S3_CA,
    ACT_NONE
  } act_cause_e;

  localparam int NUM_ACT_CAUSES = int'(ACT_NONE);

  tmc_tb_config cfg;

  longint       acts;
  longint       cols;
  longint       pre_pb;
  longint       pre_pb_wasted;
  longint       pre_ab;
  longint       pre_ab_wasted;
  longint       turnarounds;
  longint       turnaround_ck;

  // A bank counts as used once a column command has reached its open row.
  bit           open            [NUM_SC][NUM_BANKS];
  bit           used            [NUM_SC][NUM_BANKS];
  bit           have_burst      [NUM_SC];
  bit           last_write      [NUM_SC];
  longint       last_start      [NUM_SC];

  // idle-cause inputs: the probe sample of the previous cycle, the cause of each cycle's column
  // slot as seen on the PHY, the data bursts and the refresh busy time of each rank
  tb_sched_probe_t probe_now       [NUM_SC];
  tb_sched_probe_t probe_prev      [NUM_SC];
  bit              probe_seen      [NUM_SC];
  longint          cause_base      [NUM_SC];
  byte unsigned    cause_of        [NUM_SC][$];
  longint          probe_mismatch;
  // a port holds requests back at its outstanding limit in this cycle
  bit              host_held;
  bit              host_held_prev;
  longint          burst_start     [NUM_SC][$];
  bit              burst_write     [NUM_SC][$];
  longint          refresh_until   [NUM_SC][MAX_RANKS];
  longint          act_time        [NUM_SC][$];
  byte unsigned    row_use         [NUM_SC][$];

  // ACT-slot inputs: the probe samples of the stage 1 and stage 3 cycles of each PHY cycle,
  // the recent ACTs of each rank and bank group, and per cycle whether tFAW and tRRD_S allowed
  // an ACT and the cause if none issued
  tb_sched_probe_t probe_back      [NUM_SC][2];
  int              probe_history   [NUM_SC];
  longint          rank_acts       [NUM_SC][MAX_RANKS][$];
  longint          bg_act          [NUM_SC][MAX_RANKS][1 << BG_W];
  longint          bank_act        [NUM_SC][NUM_BANKS];
  longint          bank_closed     [NUM_SC][NUM_BANKS];
  bit              act_allowed     [NUM_SC][$];
  byte unsigned    act_cause       [NUM_SC][$];
  bit              act_second      [NUM_SC][$];
  shortint         rq_occupancy    [NUM_SC][$];
  shortint         wq_occupancy    [NUM_SC][$];
  bit              ar_stalled      [$];
  longint          ar_base;

  function new(tmc_tb_config cfg);
    this.cfg = cfg;
    clear();
  endfunction

  function void clear();
    acts          = 0;
    cols          = 0;
    pre_pb        = 0;
    pre_pb_wasted = 0;
    pre_ab        = 0;
    pre_ab_wasted = 0;
    turnarounds   = 0;
    turnaround_ck = 0;
    probe_mismatch = 0;
    for (int sc = 0; sc < NUM_SC; sc++) begin
      probe_seen[sc] = 0;
      cause_base[sc] = 0;
      cause_of[sc].delete();
      burst_start[sc].delete();
      burst_write[sc].delete();
      act_time[sc].delete();
      row_use[sc].delete();
      probe_history[sc] = 0;
      act_allowed[sc].delete();
      act_cause[sc].delete();
      act_second[sc].delete();
      rq_occupancy[sc].delete();
      wq_occupancy[sc].delete();
      for (int b = 0; b < NUM_BANKS; b++) begin
        bank_act[sc][b]    = LONG_AGO;
        bank_closed[sc][b] = LONG_AGO;
      end
      for (int r = 0; r < MAX_RANKS; r++) begin
        rank_acts[sc][r].delete();
        for (int g = 0; g < (1 << BG_W); g++) bg_act[sc][r][g] = LONG_AGO;
      end
      for (int r = 0; r < MAX_RANKS; r++) refresh_until[sc][r] = LONG_AGO;
    end
    ar_stalled.delete();
    ar_base = 0;
    reset_banks();
  endfunction

  // sample of the scheduler probe for the cycle that just ended
  function void probe(int sc, tb_sched_probe_t sample);
    probe_now[sc] = sample;
  endfunction

  function void reset_banks();
    for (int sc = 0; sc < NUM_SC; sc++) begin
      have_burst[sc] = 0;
      for (int b = 0; b < NUM_BANKS; b++) begin
        open[sc][b] = 0;
        used[sc][b] = 0;
      end
    end
  endfunction

  // A bank closed with no column command since its ACT was opened for nothing.
  function void close_bank(int sc, int b, ref longint wasted);
    if (open[sc][b] && !used[sc][b]) wasted++;
    open[sc][b] = 0;
    used[sc][b] = 0;
  endfunction

  function void observe(tb_dut_out_t o, longint cycle, bit in_reset);
    if (ar_stalled.size() == 0) ar_base = cycle;
    ar_stalled.push_back(o.arready == '0);
    for (int sc = 0; sc < NUM_SC; sc++) begin
      record_cause(sc, o, cycle, in_reset);
      record_act_cause(sc, o, cycle, in_reset);
      probe_back[sc][1] = probe_back[sc][0];
      probe_back[sc][0] = probe_prev[sc];
      probe_history[sc] = in_reset ? 0 : probe_history[sc] + 1;
      probe_prev[sc]    = probe_now[sc];
      probe_seen[sc]    = !in_reset;
    end
    host_held_prev = host_held;
    if (in_reset) begin
      reset_banks();
      return;
    end
    for (int sc = 0; sc < NUM_SC; sc++) begin
      // slots in CA order
      tmc_phy_cmd_t slots[$];
      tmc_phy_cmd_t first;
      for (int s = 0; s < NUM_SLOTS; s++) if (o.phy_cmd[sc][s].valid) slots.push_back(o.phy_cmd[sc][s]);
      if (slots.size() == 2 && slots[1].phase < slots[0].phase) begin
        first    = slots[1];
        slots[1] = slots[0];
        slots[0] = first;
      end
      foreach (slots[i]) command(sc, slots[i], 8 * cycle + slots[i].phase);
    end
  endfunction

  // The PHY command register holds the slots one cycle, so the probe sample of the previous
  // cycle belongs to the commands seen on the PHY in this one.
  function void record_cause(int sc, tb_dut_out_t o, longint cycle, bit in_reset);
    tb_sched_probe_t p = probe_prev[sc];
    bit              column = o.phy_cmd[sc][0].valid && is_column(o.phy_cmd[sc][0].cmd);
    bit              refresh = 1;
    bit              batch_empty = p.write_mode ? p.wq_empty : p.rq_empty;
    idle_cause_e     cause;
    if (cause_of[sc].size() == 0) cause_base[sc] = cycle;
    for (int r = 0; r < cfg.ranks; r++) if (8 * cycle >= refresh_until[sc][r]) refresh = 0;
    if (!probe_seen[sc] || in_reset) cause = IDLE_NO_CANDIDATE;
    else if (column) cause = IDLE_PHASE;
    else if (refresh || p.drain) cause = IDLE_REFRESH;
    else if (p.rq_empty && p.wq_empty || batch_empty) cause = IDLE_QUEUE_EMPTY;
    else if (p.col_issued && p.col_fwd) cause = IDLE_FORWARD;
    else if (p.col_cand && !p.col_issued) cause = IDLE_STAGE3;
    else if (p.row_maint) cause = IDLE_MAINTENANCE;
    else if (host_held_prev) cause = IDLE_INSERT_LIMIT;
    else cause = IDLE_NO_CANDIDATE;
    if (probe_seen[sc] && !in_reset && column != (p.col_issued && !p.col_fwd)) probe_mismatch++;
    cause_of[sc].push_back(byte'(cause));
    // row slot of the same cycle: 0 none, 1 ACT or PRE, 2 candidate not issued, 3 maintenance
    row_use[sc].push_back(!probe_seen[sc] || in_reset ? 8'd0 : p.row_issued ? 8'd1 :
                          p.row_maint ? 8'd3 : p.row_cand ? 8'd2 : 8'd0);
  endfunction

  // Bank constraint that holds an ACT to a bank longest past the given CK: 0 none, 1 tRP, 2 tRC,
  // 3 tRRD_L, each from the PHY commands to the bank and its bank group
  function int bank_hold(int sc, int b, longint t, output longint free_at);
    int rank = b / BANKS_PER_RANK;
    int bg = (b % BANKS_PER_RANK) >> BA_W;
    int result = 0;
    free_at = t;
    if (bank_closed[sc][b] + cfg.tim.t_rp > free_at) begin
      free_at  = bank_closed[sc][b] + cfg.tim.t_rp;
      result = 1;
    end
    if (bank_act[sc][b] + cfg.tim.t_rc > free_at) begin
      free_at  = bank_act[sc][b] + cfg.tim.t_rc;
      result = 2;
    end
    if (bg_act[sc][rank][bg] + cfg.tim.t_rrd_l > free_at) begin
      free_at  = bg_act[sc][rank][bg] + cfg.tim.t_rrd_l;
      result = 3;
    end
    return result;
  endfunction

  // The PHY cycle's ACT is decided in stage 3 one cycle earlier, from a row candidate picked
  // in stage 2 from the stage 1 bits of the cycle before that. A cycle without an ACT in which
  // tFAW and tRRD_S allowed one for some rank gets the first cause that applies to the ranks
  // they allowed: a maintenance command or refresh, a precharge in the row slot, a failed ACT
  // candidate in stage 3, then the queued misses of stage 1.
  function void record_act_cause(int sc, tb_dut_out_t o, longint cycle, bit in_reset);
    tb_sched_probe_t      s3 = probe_prev[sc];
    tb_sched_probe_t      s1 = probe_back[sc][1];
    tmc_phy_cmd_t         row = o.phy_cmd[sc][1];
    logic [MAX_RANKS-1:0] allowed = '0;
    logic [MAX_RANKS-1:0] open = '0;
    bit                   act = row.valid && row.cmd == CMD_ACT;
    act_cause_e           cause = ACT_NONE;
    rq_occupancy[sc].push_back(shortint'(probe_now[sc].rq_count));
    wq_occupancy[sc].push_back(shortint'(probe_now[sc].wq_count));
    for (int r = 0; r < cfg.ranks; r++) begin
      longint earliest = 0;
      int     n = rank_acts[sc][r].size();
      if (n > 0) earliest = rank_acts[sc][r][n-1] + cfg.tim.t_rrd_s;
      if (n >= 4 && rank_acts[sc][r][n-4] + cfg.tim.t_faw > earliest)
        earliest = rank_acts[sc][r][n-4] + cfg.tim.t_faw;
      allowed[r] = !in_reset && earliest <= 8 * cycle + NUM_PHASES - 1;
      open[r] = allowed[r] && 8 * cycle >= refresh_until[sc][r] && !s1.drain_rank[r] &&
        !s3.drain_rank[r];
    end
    if (probe_history[sc] >= 3 && (s3.act_outcome == ROW_ISSUED) != act) probe_mismatch++;
    if (allowed != '0 && !act) begin
      if (probe_history[sc] < 3 || open == '0) cause = ACT_REFRESH;
      else if (row.valid && row.cmd != CMD_PREPB) cause = ACT_REFRESH;
      else if (row.valid) cause = ACT_PRECHARGE;
      else if (s3.act_outcome != ROW_NONE && open[s3.act_rank]) begin
        unique case (s3.act_outcome)
          ROW_TAKEN:     cause = ACT_REFRESH;
          ROW_SAME_BANK: cause = ACT_S3_SAME_BANK;
          ROW_GATE:      cause = ACT_S3_GATE;
          ROW_TIMING: begin
            longint free_at;
            int     hold = bank_hold(sc, int'(s3.act_bank), 8 * cycle + NUM_PHASES - 1, free_at);
            cause = hold == 0 ? ACT_S3_TIMING : act_cause_e'(int'(ACT_S3_RP) + hold - 1);
          end
          default:       cause = ACT_S3_CA;
        endcase
      end else if ((s1.miss & open) == '0) cause = ACT_NO_MISS;
      else if ((s1.miss_closed & open) == '0) cause = ACT_OPEN_BANK;
      else if ((s1.miss_timed & open) == '0) begin
        // the bank that comes free first names the constraint
        longint soonest = NEVER;
        cause = ACT_TIMING_OTHER;
        for (int b = 0; b < NUM_BANKS; b++) begin
          longint free_at;
          int     hold;
          if (!s1.miss_banks[b] || !open[b/BANKS_PER_RANK]) continue;
          hold = bank_hold(sc, b, 8 * cycle + NUM_PHASES - 1, free_at);
          if (free_at < soonest) begin
            soonest = free_at;
            cause   = hold == 0 ? ACT_TIMING_OTHER : act_cause_e'(int'(ACT_TIMING_RP) + hold - 1);
          end
        end
      end
      else if ((s1.miss_ready & open) == '0) begin
        int most = -1;
        for (int g = 0; g < NUM_ACT_GATES; g++) begin
          int held = 0;
          for (int r = 0; r < MAX_RANKS; r++) if (open[r]) held += int'(s1.miss_held[r][g]);
          if (held > most) begin
            most  = held;
            cause = act_cause_e'(int'(ACT_GATE_REFRESH) + g);
          end
        end
      end else cause = s3.pre_cand ? ACT_PICK_PRECHARGE : ACT_NO_CANDIDATE;
    end
    act_allowed[sc].push_back(allowed != '0);
    act_cause[sc].push_back(byte'(cause));
    act_second[sc].push_back(act && s3.act_second);
  endfunction

  function void command(int sc, tmc_phy_cmd_t cmd, longint t);
    int b = int'({cmd.rank, cmd.bg, cmd.ba});
    if (cmd.cmd inside {CMD_RD, CMD_RDA, CMD_WR, CMD_WRA, CMD_MRR}) begin
      burst_start[sc].push_back(t + (cmd.cmd inside {CMD_WR, CMD_WRA} ? cfg.tim.cwl : cfg.tim.cl));
      burst_write[sc].push_back(cmd.cmd inside {CMD_WR, CMD_WRA});
    end
    if (cmd.cmd == CMD_ACT) begin
      act_time[sc].push_back(t);
      rank_acts[sc][cmd.rank].push_back(t);
      if (rank_acts[sc][cmd.rank].size() > 4) void'(rank_acts[sc][cmd.rank].pop_front());
      bg_act[sc][cmd.rank][cmd.bg] = t;
      bank_act[sc][b] = t;
    end
    // when each bank's precharge starts
    case (cmd.cmd)
      CMD_RDA:   bank_closed[sc][b] = t + cfg.tim.t_rtp;
      CMD_WRA:   bank_closed[sc][b] = t + cfg.tim.cwl + 8 + cfg.tim.t_wr;
      CMD_PREPB: bank_closed[sc][b] = t;
      CMD_PREAB:
      for (int k = 0; k < BANKS_PER_RANK; k++) bank_closed[sc][int'(cmd.rank) * BANKS_PER_RANK + k] = t;
      default: ;
    endcase
    if (cmd.cmd == CMD_REFAB) refresh_until[sc][cmd.rank] = t + cfg.tim.t_rfc;
    if (cmd.cmd == CMD_RFMAB) refresh_until[sc][cmd.rank] = t + cfg.tim.t_rfm;
    case (cmd.cmd)
      CMD_ACT: begin
        acts++;
        open[sc][b] = 1;
        used[sc][b] = 0;
      end
      CMD_RD, CMD_RDA, CMD_WR, CMD_WRA: begin
        bit     write = cmd.cmd inside {CMD_WR, CMD_WRA};
        longint start = t + (write ? cfg.tim.cwl : cfg.tim.cl);
        cols++;
        used[sc][b] = 1;
        if (cmd.cmd inside {CMD_RDA, CMD_WRA}) begin
          open[sc][b] = 0;
          used[sc][b] = 0;
        end
        // the data-bus gap at a change of direction, beyond one burst
        if (have_burst[sc] && write != last_write[sc]) begin
          turnarounds++;
          if (start - last_start[sc] > 8) turnaround_ck += start - last_start[sc] - 8;
        end
        have_burst[sc] = 1;
        last_write[sc] = write;
        last_start[sc] = start;
      end
      CMD_PREPB: begin
        pre_pb++;
        close_bank(sc, b, pre_pb_wasted);
      end
      CMD_PREAB, CMD_REFAB, CMD_RFMAB, CMD_SRE: begin
        if (cmd.cmd == CMD_PREAB) pre_ab++;
        for (int k = 0; k < BANKS_PER_RANK; k++)
        close_bank(sc, int'(cmd.rank) * BANKS_PER_RANK + k, pre_ab_wasted);
      end
      default: ;
    endcase
  endfunction

  function void report(string speed);
    real per_col = cols > 0 ? real'(acts) / cols : 0.0;
    real wasted = cols > 0 ? real'(pre_pb_wasted + pre_ab_wasted) / cols : 0.0;
    $display("METRIC act_per_column_%s %0.3f (%0d ACT, %0d column commands)", speed, per_col,
             acts, cols);
    $display(
        "METRIC pre_without_column_%s %0.3f per column command (%0d of %0d PREpb, %0d by PREab or refresh)",
        speed, wasted, pre_pb_wasted, pre_pb, pre_ab_wasted);
    $display("METRIC turnaround_cycles_%s %0.1f (%0d direction changes, %0d CK of data-bus gap)",
             speed, turnaround_ck / 8.0, turnarounds, turnaround_ck);
  endfunction
  // Cause of one idle CK that a burst of the given direction could have filled: the command
  // cycle whose burst would have started there, or the turnaround, up to the least gap that the
  // programmed timings allow at a change of direction.
  function idle_cause_e idle_cause(int sc, longint x, bit known, bit prev_write, longint prev_end,
                                   bit next_write);
    longint least;
    longint t;
    longint cycle;
    if (known && prev_write != next_write) begin
      least = prev_write ? cfg.tim.cl + cfg.tim.t_wtr_s :
        cfg.tim.t_rtw + cfg.tim.cwl - cfg.tim.cl - 8;
      if (x < prev_end + least) return IDLE_TURNAROUND;
    end
    t     = x - (next_write ? cfg.tim.cwl : cfg.tim.cl);
    cycle = (t >= 0 ? t / 8 : -1) - cause_base[sc];
    if (cycle < 0 || cycle >= cause_of[sc].size()) return IDLE_NO_CANDIDATE;
    return idle_cause_e'(cause_of[sc][cycle]);
  endfunction

  // Every idle data-bus CK in [first, last) of each subchannel gets one cause. The causes must
  // add up to the idle CK counted from the bursts alone.
  function void report_idle(string speed, longint first, longint last);
    longint counts[NUM_CAUSES];
    longint idle = 0;
    longint total = 0;
    string  line;
    foreach (counts[c]) counts[c] = 0;
    for (int sc = 0; sc < NUM_SC; sc++) begin
      int     order[$];
      bit     known = 0;
      bit     prev_write = 0;
      longint prev_end = first;
      foreach (burst_start[sc][i]) order.push_back(i);
      order.sort() with (burst_start[sc][item]);
      idle += last - first;
      foreach (order[k]) begin
        longint start = burst_start[sc][order[k]];
        bit     write = burst_write[sc][order[k]];
        longint lo = start > first ? start : first;
        longint hi = start + 8 < last ? start + 8 : last;
        if (hi > lo) idle -= hi - lo;
        for (longint x = prev_end > first ? prev_end : first; x < start && x < last; x++)
        counts[idle_cause(sc, x, known, prev_write, prev_end, write)]++;
        if (start + 8 > prev_end) prev_end = start + 8;
        known      = 1;
        prev_write = write;
      end
      for (longint x = prev_end > first ? prev_end : first; x < last; x++)
      counts[idle_cause(sc, x, 0, prev_write, prev_end, 0)]++;
    end
    foreach (counts[c]) total += counts[c];
    line = $sformatf(
        "METRIC idle_ck_%s %0d of %0d CK: turnaround %0d, no candidate %0d, failed at stage 3 %0d, ",
        speed, idle, NUM_SC * (last - first), counts[IDLE_TURNAROUND], counts[IDLE_NO_CANDIDATE],
        counts[IDLE_STAGE3]);
    line = {
      line,
      $sformatf(
          "forward %0d, row slot maintenance %0d, refresh %0d, queue empty %0d, insert limit %0d, issue phase %0d",
          counts[IDLE_FORWARD], counts[IDLE_MAINTENANCE], counts[IDLE_REFRESH],
          counts[IDLE_QUEUE_EMPTY], counts[IDLE_INSERT_LIMIT], counts[IDLE_PHASE])
    };
    $display("%s", line);
    begin
      longint window_acts = 0;
      longint slot_use[4] = '{0, 0, 0, 0};
      real    per_act = cfg.tim.t_faw / 4.0 > cfg.tim.t_rrd_s ? cfg.tim.t_faw / 4.0 : cfg.tim.t_rrd_s;
      for (int sc = 0; sc < NUM_SC; sc++)
      foreach (act_time[sc][i]) if (act_time[sc][i] >= first && act_time[sc][i] < last) window_acts++;
      for (int sc = 0; sc < NUM_SC; sc++)
      for (longint c = first / 8 - cause_base[sc]; c < last / 8 - cause_base[sc]; c++)
      if (c >= 0 && c < row_use[sc].size()) slot_use[row_use[sc][c]]++;
      $display("METRIC row_slot_%s ACT or PRE %0d, candidate not issued %0d, maintenance %0d, empty %0d cycles",
               speed, slot_use[1], slot_use[2], slot_use[3], slot_use[0]);
      $display("METRIC act_rate_%s %0.3f of the tFAW and tRRD_S limit (%0d ACT in %0d CK)", speed,
               window_acts * per_act / (NUM_SC * (last - first)), window_acts, NUM_SC * (last - first));
    end
    if (total != idle)
      tmc_tb_log::fail($sformatf("idle causes add up to %0d CK, the bursts leave %0d idle", total,
                                 idle));
    report_act_slot(speed, first / 8, last / 8);
    report_occupancy(speed, first / 8, last / 8);
    if (probe_mismatch != 0)
      tmc_tb_log::fail($sformatf(
                       "scheduler probe and PHY disagree on the column slot or an ACT in %0d cycles",
                       probe_mismatch));
  endfunction

  // Every cycle of [first, last) in which tFAW and tRRD_S allowed an ACT and none issued gets
  // one cause. The causes must add up to the allowed cycles less the ACTs on the PHY.
  function void report_act_slot(string speed, longint first, longint last);
    longint counts[NUM_ACT_CAUSES];
    longint allowed = 0;
    longint acts = 0;
    longint total = 0;
    longint held = 0;
    longint stage3 = 0;
    longint timing = 0;
    longint second = 0;
    string  line;
    foreach (counts[c]) counts[c] = 0;
    for (int sc = 0; sc < NUM_SC; sc++) begin
      for (longint c = first - cause_base[sc]; c < last - cause_base[sc]; c++) begin
        if (c < 0 || c >= act_allowed[sc].size()) continue;
        if (act_allowed[sc][c]) allowed++;
        if (act_cause[sc][c] != byte'(ACT_NONE)) counts[act_cause[sc][c]]++;
        if (act_second[sc][c]) second++;
      end
      foreach (act_time[sc][i]) if (act_time[sc][i] / 8 >= first && act_time[sc][i] / 8 < last) acts++;
    end
    foreach (counts[c]) total += counts[c];
    for (int c = ACT_GATE_REFRESH; c <= ACT_GATE_RECHECK; c++) held += counts[c];
    for (int c = ACT_TIMING_RP; c <= ACT_TIMING_OTHER; c++) timing += counts[c];
    for (int c = ACT_S3_SAME_BANK; c <= ACT_S3_CA; c++) stage3 += counts[c];
    line = $sformatf(
        "METRIC act_slot_%s %0d of %0d cycles that allowed an ACT had none (%0d ACT, %0d of the second candidate): ",
        speed, total, allowed, acts, second);
    line = {line, $sformatf("refresh or maintenance %0d, precharge %0d, no queued miss %0d, ",
                            counts[ACT_REFRESH], counts[ACT_PRECHARGE], counts[ACT_NO_MISS])};
    line = {line, $sformatf("every miss to an open bank %0d, bank timing %0d, held by a gate %0d, ",
                            counts[ACT_OPEN_BANK], timing, held)};
    line = {line, $sformatf("no ACT candidate %0d, failed at stage 3 %0d",
                            counts[ACT_NO_CANDIDATE] + counts[ACT_PICK_PRECHARGE], stage3)};
    $display("%s", line);
    line = $sformatf("METRIC act_slot_timing_%s tRP %0d, tRC %0d, tRRD_L %0d, other %0d", speed,
                     counts[ACT_TIMING_RP], counts[ACT_TIMING_RC], counts[ACT_TIMING_RRD_L],
                     counts[ACT_TIMING_OTHER]);
    $display("%s", line);
    line = $sformatf("METRIC act_slot_gate_%s refresh block %0d, PRAC %0d, port budget %0d, ",
                     speed, counts[ACT_GATE_REFRESH], counts[ACT_GATE_PRAC], counts[ACT_GATE_PORT]);
    line = {line, $sformatf("cap of the current batch %0d, cap of the next batch %0d, re-check %0d",
                            counts[ACT_GATE_CAP_CURRENT], counts[ACT_GATE_CAP_NEXT],
                            counts[ACT_GATE_RECHECK])};
    $display("%s", line);
    line = $sformatf("METRIC act_slot_stage3_%s no candidate %0d, precharge candidate %0d, ",
                     speed, counts[ACT_NO_CANDIDATE], counts[ACT_PICK_PRECHARGE]);
    line = {line, $sformatf("failed on same bank %0d, gate %0d, tRP %0d, tRC %0d, tRRD_L %0d, ",
                            counts[ACT_S3_SAME_BANK], counts[ACT_S3_GATE], counts[ACT_S3_RP],
                            counts[ACT_S3_RC], counts[ACT_S3_RRD_L])};
    line = {line, $sformatf("other timing %0d, CA bus %0d", counts[ACT_S3_TIMING],
                            counts[ACT_S3_CA])};
    $display("%s", line);
    if (total != allowed - acts)
      tmc_tb_log::fail($sformatf(
                       "ACT-slot causes add up to %0d cycles, %0d allowed cycles less %0d ACT leave %0d",
                       total, allowed, acts, allowed - acts));
  endfunction

  // read and write queue occupancy per subchannel and the cycles in which no port takes a read
  function void report_occupancy(string speed, longint first, longint last);
    string  line = $sformatf("METRIC queue_occupancy_%s", speed);
    longint stalled = 0;
    longint cycles = 0;
    for (int sc = 0; sc < NUM_SC; sc++) begin
      shortint rq[$];
      shortint wq[$];
      longint  full = 0;
      for (longint c = first - cause_base[sc]; c < last - cause_base[sc]; c++) begin
        if (c < 0 || c >= rq_occupancy[sc].size()) continue;
        rq.push_back(rq_occupancy[sc][c]);
        wq.push_back(wq_occupancy[sc][c]);
        if (rq_occupancy[sc][c] == RQ_DEPTH) full++;
      end
      if (rq.size() == 0) continue;
      rq.sort();
      wq.sort();
      line = {line, $sformatf(" subchannel %0d read median %0d, %0.3f at %0d, write median %0d;", sc,
                              rq[rq.size()/2], real'(full) / rq.size(), RQ_DEPTH, wq[wq.size()/2])};
    end
    for (longint c = first - ar_base; c < last - ar_base; c++) begin
      if (c < 0 || c >= ar_stalled.size()) continue;
      cycles++;
      if (ar_stalled[c]) stalled++;
    end
    $display("%s every AR ready low %0.3f", line, cycles > 0 ? real'(stalled) / cycles : 0.0);
  endfunction
endclass
