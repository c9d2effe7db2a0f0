// Top-level tests of DRAM reset under traffic and of a port that holds its whole read quota
class tmc_tb_reset_test extends tmc_tb_seq_test;
  localparam int DRAM_RESET_CYCLES = 500;
  localparam int PORT_BURSTS = 64;
  localparam int AR_QUEUE = 2;

  int dram_resets_seen;

  function new(tmc_tb_env env);
    super.new(env);
  endfunction

  virtual task dispatch(string test, output bit known);
    known = 1;
    case (test)
      "dram_reset_traffic": test_dram_reset_traffic();
      "dram_reset_restart": test_dram_reset_restart();
      "dram_reset_late_cold_start": test_dram_reset_late_cold_start();
      "bringup_refresh_early": test_bringup_refresh_early();
      "rob_stall":          test_rob_stall();
      "checker_selftest": begin
        reset_selftest();
        super.dispatch(test, known);
      end
      default:              super.dispatch(test, known);
    endcase
  endtask

  // The content of every line of a subchannel is undefined from the first cycle of its DRAM
  // reset.
  task watch_dram_reset();
    longint seen[NUM_SC];
    foreach (seen[sc]) seen[sc] = env.phys[sc].dram_reset_first;
    forever begin
      @(env.tick);
      foreach (env.phys[sc])
      if (env.phys[sc].dram_reset_first != seen[sc]) begin
        seen[sc] = env.phys[sc].dram_reset_first;
        env.model.dram_reset(sc, seen[sc]);
        dram_resets_seen++;
        tmc_tb_log::info($sformatf("subchannel %0d: DRAM reset from cycle %0d", sc, seen[sc]));
      end
    end
  endtask

  task wait_dram_reset(bit low, longint limit, string what);
    longint start = env.cycle;
    foreach (env.phys[sc])
    while (env.phys[sc].dram_reset_low != low) begin
      @(env.tick);
      if (env.cycle - start > limit)
        tmc_tb_log::fail($sformatf("%s: DRAM reset of subchannel %0d not %s after %0d cycles", what,
                                   sc, low ? "asserted" : "released", limit));
    end
  endtask

  // a random number of bursts completed, with the rest still running
  task wait_completed(int low, int high);
    longint target = env.scoreboard.reads_done + env.scoreboard.writes_done +
        $urandom_range(low, high);
    while (env.scoreboard.reads_done + env.scoreboard.writes_done < target) @(env.tick);
  endtask

  function void traffic_running(string what);
    if (env.pending() == 0 || quiet(50))
      tmc_tb_log::fail($sformatf("%s: no traffic in flight, %0d bursts pending", what,
                                 env.pending()));
  endfunction

  // The read must be presented in the first cycle with the pin high on both subchannels.
  function void first_cycle_access(tmc_tb_axi_txn txn, string what);
    foreach (env.phys[sc])
    if (txn.t_request != env.phys[sc].dram_reset_end)
      tmc_tb_log::fail($sformatf(
                       "%s: %s presented in cycle %0d, DRAM reset of subchannel %0d ended in cycle %0d",
                       what,
                       txn.is_write ? "AW" : "AR",
                       txn.t_request,
                       sc,
                       env.phys[sc].dram_reset_end
                       ));
  endfunction

  // bursts accepted before the given cycle and not yet completed
  function void outstanding_before(longint cycle, ref tmc_tb_axi_txn bursts[$]);
    bursts.delete();
    foreach (env.masters[p]) begin
      foreach (env.masters[p].reads_out[id])
      foreach (env.masters[p].reads_out[id][i])
      if (env.masters[p].reads_out[id][i].t_start < cycle)
        bursts.push_back(env.masters[p].reads_out[id][i]);
      foreach (env.masters[p].writes_out[i])
      if (env.masters[p].writes_out[i].t_start < cycle) bursts.push_back(env.masters[p].writes_out[i]);
    end
  endfunction

  // Port 3 is kept free for the accesses in the first cycle after a reset.
  task traffic_but_last_port(int bursts_per_port);
    for (int n = 0; n < bursts_per_port; n++)
      for (int p = 0; p < NUM_PORTS - 1; p++)
        send(p, random_txn(p, $urandom_range(0, 99) >= 66, pool_line(), 0));
  endtask

  // Full lines written after the reset must read back exactly.
  task check_rewritten(int count);
    longint lines[$];
    for (int i = 0; i < count; i++) begin
      longint line = random_line();
      lines.push_back(line);
      send(i % NUM_PORTS, make(1, i % NUM_PORTS, line << 6, 1, 5, AXI_BURST_INCR));
    end
    wait_idle();
    foreach (lines[i]) send((i + 1) % NUM_PORTS, make(0, (i + 1) % NUM_PORTS, lines[i] << 6, 1, 5,
                                                       AXI_BURST_INCR));
    wait_idle();
  endtask

  // DRAM_RESET written under random traffic on both subchannels, then released with an AR and
  // a full-line AW presented in the first cycle with the pin high, and the cold-start program
  // run again. Refresh stays enabled throughout.
  task test_dram_reset_traffic();
    tmc_tb_apb_op  release_write = new(1, DRAM_RESET_OFFSET, 32'h3);
    tmc_tb_apb_op  restart = new(1, SEQ_CMD_OFFSET, 32'(1) << SEQ_CMD_COLD_START_LSB);
    tmc_tb_axi_txn first_read = make(0, NUM_PORTS - 1, random_line() << 6, 1, 5, AXI_BURST_INCR);
    longint        written_line = random_line();
    tmc_tb_axi_txn first_write = make(1, NUM_PORTS - 1, written_line << 6, 1, 5, AXI_BURST_INCR);
    longint        low_at;
    longint        written_at;
    bit     [31:0] status;
    tmc_tb_axi_txn accepted[$];
    wait_reset_release();
    program_registers();
    fork
      watch_dram_reset();
    join_none
    backpressure(80, 80, 5);
    env.masters[NUM_PORTS-1].gap_percent = 0;
    traffic_but_last_port(600);
    wait_completed(300, 600);
    traffic_running("DRAM reset");

    // The queues drain and the sequencer parks with init_done low before the pin falls. A burst
    // accepted before the write but not yet queued waits for the next cold start, and a read
    // of it then returns what the DRAM holds after the reset.
    apb_write(DRAM_RESET_OFFSET, 32'h0);
    written_at = env.cycle;
    outstanding_before(written_at, accepted);
    do apb_read(SEQ_STATUS_OFFSET, status);
    while (status[SEQ_STATUS_INIT_DONE_LSB] && env.cycle - written_at < 40000);
    if (status[SEQ_STATUS_INIT_DONE_LSB] || status[SEQ_STATUS_BUSY_LSB])
      tmc_tb_log::fail($sformatf("SEQ_STATUS %08h after DRAM_RESET was cleared", status));
    wait_dram_reset(1, 4, "sequencer parked");
    low_at = env.phys[0].dram_reset_first;
    tmc_tb_log::info($sformatf("DRAM reset asserted in cycle %0d, %0d bursts pending", low_at,
                               env.pending()));
    // A cold start while the register still holds the reset is rejected and changes nothing.
    apb_write(IRQ_RAW_OFFSET, 32'(1) << IRQ_RAW_SEQ_REJECTED_LSB);
    apb_write(SEQ_CMD_OFFSET, 32'(1) << SEQ_CMD_COLD_START_LSB);
    expect_rejected(1, "cold start with DRAM_RESET at 0");
    apb_write(IRQ_RAW_OFFSET, 32'(1) << IRQ_RAW_SEQ_REJECTED_LSB);
    wait_cycles(DRAM_RESET_CYCLES);
    foreach (env.phys[sc])
    if (!env.phys[sc].dram_reset_low || env.phys[sc].last_command_cycle >= low_at)
      tmc_tb_log::fail($sformatf("subchannel %0d: pin released or a command issued while parked",
                                 sc));

    foreach (env.phys[sc]) env.phys[sc].expect_program(env.cfg.cold_program, 0, 1);

    // Zero wait states: the access phase that follows the setup is the write's cycle w, the
    // pin rises in w + 1, and accesses queued now are presented in w + 1.
    env.apb.queue.push_back(release_write);
    env.apb.queue.push_back(restart);
    while (!(env.apb.state == tmc_tb_apb_driver::APB_ACCESS && env.apb.current == release_write))
      @(env.tick);
    send(NUM_PORTS - 1, first_read);
    send(NUM_PORTS - 1, first_write);
    while (!restart.done) @(env.tick);
    if (release_write.slverr || restart.slverr) tmc_tb_log::fail("PSLVERR on the restart writes");
    wait_dram_reset(0, 10, "DRAM_RESET released");
    first_cycle_access(first_read, "DRAM_RESET released");
    first_cycle_access(first_write, "DRAM_RESET released");
    wait_sequencer("cold start after the DRAM reset", 200000);
    apb_expect(SEQ_STATUS_OFFSET, 32'(1) << SEQ_STATUS_INIT_DONE_LSB,
               32'(1) << SEQ_STATUS_INIT_DONE_LSB, "init done after the DRAM reset");

    random_traffic(100, 66, 0, 1);
    wait_idle();
    foreach (accepted[i])
    if (accepted[i].t_done < 0)
      tmc_tb_log::fail($sformatf(
                       "burst accepted in cycle %0d, before the DRAM_RESET write in cycle %0d, never completed: %s",
                       accepted[i].t_start,
                       written_at,
                       accepted[i].describe()
                       ));
    send(0, make(0, 0, written_line << 6, 1, 5, AXI_BURST_INCR));
    check_rewritten(64);
    if (dram_resets_seen != NUM_SC)
      tmc_tb_log::fail($sformatf("%0d DRAM resets seen, expected one per subchannel",
                                 dram_resets_seen));
    $display("METRIC dram_reset_traffic quiesce_cycles %0d", low_at - written_at);
    report_refresh("dram_reset_traffic");
  endtask

  // DRAM_RESET cleared under traffic with refresh enabled, released, and the cold_start
  // written only after twelve tREFI, well beyond any postponement limit. Refresh is held from
  // the park until the cold_start is taken, so the debt check starts again with the program.
  // Port 3 is given more reads than a port can hold during the program, so that an AR is
  // presented in the first cycle after the program ends.
  task test_dram_reset_late_cold_start();
    int            refi_cycles = int'(env.cfg.tim.t_refi) / 8;
    int            parked_cycles = 12 * refi_cycles;
    longint        written_line = random_line();
    tmc_tb_axi_txn first_write = make(1, NUM_PORTS - 1, written_line << 6, 1, 5, AXI_BURST_INCR);
    longint        written_at;
    longint        low_at;
    longint        started_at;
    longint        ended_at;
    bit     [31:0] status;
    tmc_tb_axi_txn accepted[$];
    tmc_tb_axi_txn reads[$];
    tmc_tb_axi_txn first_read;
    int            held_reads = 100;
    int            taken_early = 0;
    env.stall_limit = parked_cycles + DRAM_RESET_CYCLES + 20000;
    wait_reset_release();
    program_registers();
    if (!env.cfg.ref_cfg.enable) tmc_tb_log::fail("dram_reset_late_cold_start needs refresh on");
    fork
      watch_dram_reset();
    join_none
    backpressure(80, 80, 5);
    env.masters[NUM_PORTS-1].gap_percent = 0;
    traffic_but_last_port(600);
    wait_completed(300, 600);
    traffic_running("DRAM reset");

    // quiesce and park
    apb_write(DRAM_RESET_OFFSET, 32'h0);
    written_at = env.cycle;
    outstanding_before(written_at, accepted);
    do apb_read(SEQ_STATUS_OFFSET, status);
    while (status[SEQ_STATUS_INIT_DONE_LSB] && env.cycle - written_at < 40000);
    if (status[SEQ_STATUS_INIT_DONE_LSB] || status[SEQ_STATUS_BUSY_LSB])
      tmc_tb_log::fail($sformatf("SEQ_STATUS %08h after DRAM_RESET was cleared", status));
    wait_dram_reset(1, 4, "sequencer parked");
    low_at = env.phys[0].dram_reset_first;
    tmc_tb_log::info($sformatf("DRAM reset asserted in cycle %0d, %0d bursts pending", low_at,
                               env.pending()));
    wait_cycles(DRAM_RESET_CYCLES);

    // release, then a long wait while parked
    apb_write(DRAM_RESET_OFFSET, 32'h3);
    wait_dram_reset(0, 4, "DRAM_RESET released");
    wait_cycles(parked_cycles);
    foreach (env.phys[sc])
    if (env.phys[sc].last_command_cycle >= low_at)
      tmc_tb_log::fail($sformatf("subchannel %0d: command in cycle %0d while parked", sc,
                                 env.phys[sc].last_command_cycle));

    // The init_done interrupt marks the end of the program: its done_event is in the cycle
    // before o_irq rises.
    apb_write(IRQ_RAW_OFFSET, 32'(1) << IRQ_RAW_INIT_DONE_LSB);
    apb_write(IRQ_EN_OFFSET, 32'h3F | (32'(1) << IRQ_EN_INIT_DONE_LSB));
    if (env.irq_high) tmc_tb_log::fail("o_irq high before the cold start");
    foreach (env.phys[sc]) env.phys[sc].expect_program(env.cfg.cold_program, 0, 1);
    apb_write(SEQ_CMD_OFFSET, 32'(1) << SEQ_CMD_COLD_START_LSB);
    started_at = env.cycle;
    env.masters[NUM_PORTS-1].max_reads = held_reads;
    send(NUM_PORTS - 1, first_write);
    for (int i = 0; i < held_reads; i++) begin
      reads.push_back(make(0, NUM_PORTS - 1, random_line() << 6, 1, 5, AXI_BURST_INCR));
      send(NUM_PORTS - 1, reads[i]);
    end
    wait_sequencer("cold start long after the DRAM reset", 200000);
    if (env.irq_rose <= started_at)
      tmc_tb_log::fail("o_irq did not rise at the end of the cold-start program");
    ended_at = env.irq_rose - 1;
    foreach (reads[i]) if (reads[i].t_start >= 0 && reads[i].t_start <= ended_at) taken_early++;
    foreach (reads[i])
    if (reads[i].t_request >= 0 && reads[i].t_request <= ended_at + 1 &&
        (reads[i].t_start < 0 || reads[i].t_start >= ended_at + 1)) begin
      first_read = reads[i];
      break;
    end
    if (first_read == null)
      tmc_tb_log::fail($sformatf("no AR presented in cycle %0d, the first after the program",
                                 ended_at + 1));
    if (first_write.t_done >= 0 && first_write.t_done <= ended_at)
      tmc_tb_log::fail($sformatf("AW done in cycle %0d, before the program ended in cycle %0d",
                                 first_write.t_done, ended_at));
    env.masters[NUM_PORTS-1].max_reads = 64;
    apb_write(IRQ_RAW_OFFSET, 32'(1) << IRQ_RAW_INIT_DONE_LSB);
    apb_write(IRQ_EN_OFFSET, 32'h3F);

    // traffic again, then every burst accepted before the reset must have completed
    random_traffic(100, 66, 0, 1);
    wait_idle();
    wait_cycles(2 * refi_cycles);
    foreach (accepted[i])
    if (accepted[i].t_done < 0)
      tmc_tb_log::fail($sformatf(
                       "burst accepted in cycle %0d, before the DRAM_RESET write in cycle %0d, never completed: %s",
                       accepted[i].t_start,
                       written_at,
                       accepted[i].describe()
                       ));
    send(0, make(0, 0, written_line << 6, 1, 5, AXI_BURST_INCR));
    check_rewritten(64);
    if (dram_resets_seen != NUM_SC)
      tmc_tb_log::fail($sformatf("%0d DRAM resets seen, expected one per subchannel",
                                 dram_resets_seen));
    $display("METRIC dram_reset_late_cold_start parked_cycles %0d reads_taken_in_program %0d first_ar_after_program %0d",
             started_at - low_at, taken_early, first_read.t_start - ended_at);
    report_refresh("dram_reset_late_cold_start");
  endtask

  // REF_CTRL.enable written before the first cold start, with the pins released and the
  // cold_start held back for twelve tREFI.
  task test_bringup_refresh_early();
    int refi_cycles = int'(env.cfg.tim.t_refi) / 8;
    if (!env.cfg.ref_cfg.enable) tmc_tb_log::fail("bringup_refresh_early needs refresh on");
    env.stall_limit = 12 * refi_cycles + 20000;
    wait_reset_release();
    program_registers(4'hF, 12 * refi_cycles, 1);
    backpressure(80, 80, 5);
    random_traffic(100, 66, 0, 1);
    wait_idle();
    wait_cycles(2 * refi_cycles);
    random_traffic(50, 66, 0, 1);
    wait_idle();
    report_refresh("bringup_refresh_early");
  endtask

  // A cold restart under traffic whose program starts with a RESET longer than the refresh
  // postponement limit allows, with REF_CTRL.enable left set. An AR is presented in the first
  // cycle after the RESET.
  task test_dram_reset_restart();
    int            reset_wait;
    longint        low_at;
    tmc_tb_axi_txn first_read;
    reset_wait = (int'(env.cfg.tim.t_refi) / 8) * (env.cfg.ref_cfg.postpone_max + 2);
    env.cfg.cold_program.delete();
    env.cfg.cold_program.push_back(
        tmc_tb_config::instruction(SEQ_RESET, 8'd0, 8'd0, reset_wait, '1, '0));
    env.cfg.cold_program.push_back(tmc_tb_config::instruction(SEQ_WAIT, 8'd0, 8'd0, 40, '0, '0));
    env.cfg.cold_program.push_back(tmc_tb_config::instruction(SEQ_MRW, 8'd0, 8'h08));
    env.cfg.cold_program.push_back(tmc_tb_config::instruction(SEQ_MRW, 8'd8, 8'h08));
    env.cfg.cold_program.push_back(tmc_tb_config::instruction(SEQ_MPC, 8'd0, 8'h05));
    env.cfg.cold_program.push_back(tmc_tb_config::instruction(SEQ_WAIT, 8'd0, 8'd0, QUIET_WAIT));
    env.cfg.cold_program.push_back(tmc_tb_config::instruction(SEQ_MPC, 8'd0, 8'h04));
    env.cfg.cold_program.push_back(tmc_tb_config::instruction(SEQ_WAIT, 8'd0, 8'd0, 16));
    env.cfg.cold_program.push_back(tmc_tb_config::instruction(SEQ_END, 8'd0, 8'd0));
    mask_ranks(env.cfg.cold_program);
    wait_reset_release();
    program_registers();
    fork
      watch_dram_reset();
    join_none
    backpressure(80, 80, 5);
    env.masters[NUM_PORTS-1].gap_percent = 0;
    traffic_but_last_port(600);
    wait_completed(300, 600);
    traffic_running("cold restart");

    foreach (env.phys[sc]) env.phys[sc].expect_program(env.cfg.cold_program, 0, 1);
    apb_write(SEQ_CMD_OFFSET, 32'(1) << SEQ_CMD_COLD_START_LSB);
    wait_dram_reset(1, 40000, "cold restart");
    low_at = env.cycle;
    foreach (env.phys[sc])
    if (env.phys[sc].dram_reset_first != low_at)
      tmc_tb_log::fail($sformatf("RESET on subchannel %0d from cycle %0d, on subchannel 0 from %0d",
                                 sc, env.phys[sc].dram_reset_first, low_at));

    // The pin is low for reset_wait + 1 cycles, so the first cycle with it high is
    // low_at + reset_wait + 1. A burst queued at the tick of cycle c is presented in c + 2.
    wait_cycles(reset_wait - 1);
    first_read = make(0, NUM_PORTS - 1, random_line() << 6, 1, 5, AXI_BURST_INCR);
    send(NUM_PORTS - 1, first_read);
    wait_dram_reset(0, 10, "RESET instruction");
    wait_cycles(2);
    first_cycle_access(first_read, "RESET instruction");
    wait_sequencer("cold restart", 400000);
    if (!env.cfg.ref_cfg.enable) tmc_tb_log::fail("refresh was turned off");

    random_traffic(100, 66, 0, 1);
    wait_idle();
    check_rewritten(64);
    if (dram_resets_seen != NUM_SC)
      tmc_tb_log::fail($sformatf("%0d DRAM resets seen, expected one per subchannel",
                                 dram_resets_seen));
    $display("METRIC dram_reset_restart reset_cycles %0d tREFI_cycles %0d postpone_max %0d",
             reset_wait + 1, env.cfg.tim.t_refi / 8, env.cfg.ref_cfg.postpone_max);
    report_refresh("dram_reset_restart");
  endtask

  // a random line on the given subchannel
  function longint line_on(int sc);
    longint    line;
    dram_loc_t loc;
    do begin
      line = random_line();
      loc  = env.cfg.decode(line);
    end while (loc.sc != sc);
    return line;
  endfunction

  // Single-line reads from ports 1 to 3, one outstanding per port, and their worst and mean
  // latency from AR handshake to first R beat.
  task measure_latency(int reads, output longint worst, output real mean);
    tmc_tb_axi_txn sent[$];
    longint        total = 0;
    worst = 0;
    for (int p = 1; p < NUM_PORTS; p++) env.masters[p].max_reads = 1;
    for (int n = 0; n < reads; n++)
      for (int p = 1; p < NUM_PORTS; p++) begin
        tmc_tb_axi_txn txn = make(0, p, random_line() << 6, 1, 5, AXI_BURST_INCR);
        sent.push_back(txn);
        send(p, txn);
      end
    for (int p = 1; p < NUM_PORTS; p++)
    while (env.masters[p].pending() > 0) @(env.tick);
    foreach (sent[i]) begin
      longint latency = sent[i].t_first_beat - sent[i].t_start;
      total += latency;
      if (latency > worst) worst = latency;
    end
    mean = real'(total) / sent.size();
  endtask

  // Port 0 stalls its R channel and fills its table with single-line reads, 32 on each
  // subchannel. The other ports' reads must keep the latency that the specification allows
  // for the traffic they offer: the idle page-hit bound, their own row miss (tRC + tRCD), the
  // misses of the two reads of the other ports that can be ahead (tRC each) and one REFab with
  // its drain (tRAS + tRP + tRFC).
  task test_rob_stall();
    tmc_timing_t timing = env.cfg.tim;
    int          reads = 40;
    int          bound;
    int          peak = 0;
    longint      base_worst;
    longint      stall_worst;
    real         base_mean;
    real         stall_mean;
    longint      start;
    bound = env.cfg.programmed_latency() + 10 + (timing.t_rc + timing.t_rcd + 7) / 8 +
        2 * ((timing.t_rc + 7) / 8) + (timing.t_ras + timing.t_rp + timing.t_rfc + 7) / 8;
    wait_reset_release();
    program_registers();
    measure_latency(reads, base_worst, base_mean);

    // 48 reads per subchannel, alternating, so the first 64 accepted are 32 on each
    env.masters[0].rready_percent = 0;
    env.masters[0].max_reads      = 2 * PORT_BURSTS;
    for (int n = 0; n < 3 * PORT_BURSTS / 2; n++)
      send(0, make(0, 0, line_on(n % NUM_SC) << 6, 1, 5, AXI_BURST_INCR, 0, n % 8));
    start = env.cycle;
    while (env.cycle - start < 2000) begin
      @(env.tick);
      if (env.masters[0].reads_outstanding > peak) begin
        peak  = env.masters[0].reads_outstanding;
        start = env.cycle;
      end
    end
    // The table holds 64 bursts and the port's AR queue two more.
    $display("METRIC rob_stall_outstanding %0d target %0d", peak, PORT_BURSTS);
    if (peak < PORT_BURSTS || peak > PORT_BURSTS + AR_QUEUE)
      tmc_tb_log::fail($sformatf(
                       "port 0 took %0d bursts with its R channel stalled, expected %0d to %0d",
                       peak,
                       PORT_BURSTS,
                       PORT_BURSTS + AR_QUEUE
                       ));

    measure_latency(reads, stall_worst, stall_mean);
    if (env.masters[0].reads_outstanding < peak)
      tmc_tb_log::fail("port 0 completed bursts while its R channel was stalled");
    $display("METRIC rob_stall_latency %0d bound %0d idle %0d mean %0.1f idle_mean %0.1f",
             stall_worst, bound, base_worst, stall_mean, base_mean);
    if (base_worst > bound || stall_worst > bound)
      tmc_tb_log::fail($sformatf(
                       "read latency of ports 1 to 3: %0d cycles alone, %0d beside the stalled port, bound %0d",
                       base_worst,
                       stall_worst,
                       bound
                       ));
    env.masters[0].rready_percent = 100;
  endtask

  // Checker cases for the DRAM reset and the prac_en boundary, each on a fresh PHY model. The
  // pin is low in script cycles low_from to low_to.
  function void reset_script(tmc_tb_phy_model phy, tmc_phy_cmd_t slots[$], int cycles[$],
                             int low_from, int low_to, int alerts[$] = '{});
    tb_dut_out_t o;
    int          last = low_to;
    foreach (cycles[i]) if (cycles[i] > last) last = cycles[i];
    foreach (alerts[i]) if (alerts[i] > last) last = alerts[i];
    for (int c = 0; c <= last + 40; c++) begin
      o              = '0;
      o.dram_reset_n = c >= low_from && c <= low_to ? '0 : '1;
      foreach (alerts[i]) if (alerts[i] == c) phy.pending_reference.push_back(100 + c);
      foreach (slots[i]) if (cycles[i] == c) o.phy_cmd[0][is_column(slots[i].cmd)?0 : 1] = slots[i];
      phy.observe(o, 100 + c, 0, 0);
    end
  endfunction

  function void reset_selftest();
    int            cases = 0;
    tmc_prac_cfg_t prac = env.cfg.prac_cfg;
    int            maintenance = env.cfg.maintenance;
    tmc_phy_cmd_t  act = command(CMD_ACT, 0, 0, 0, 0, 1);
    tmc_phy_cmd_t  rfm = command(CMD_RFMAB, 0, 0, 0, 0, 0);
    tmc_phy_cmd_t  mrw = mode_command(CMD_MRW, 8'h00, 8'h08);
    tmc_tb_phy_model phy;
    tmc_prac_cfg_t   prac_off;
    tmc_tb_log::capture   = 1;
    env.cfg.maintenance   = 1;

    // DRAM reset
    reset_script(fresh_phy(), '{act}, '{8}, 5, 15);
    expect_caught("ACT in the middle of a DRAM reset", "while DRAM reset is asserted", cases);
    reset_script(fresh_phy(), '{act}, '{16}, 5, 15);
    expect_caught("ACT in the first cycle after a DRAM reset", "before its init program", cases);
    reset_script(fresh_phy(), '{mrw, act}, '{16, 30}, 5, 15);
    expect_clean("MRW in the first cycle after a DRAM reset, then an ACT", cases);
    env.cfg.prac_cfg.prac_en   = 1;
    env.cfg.prac_cfg.rfm_count = 1;
    reset_script(fresh_phy(), '{rfm}, '{18}, 5, 15, '{17});
    expect_clean("RFMab of an Alert after a DRAM reset, before the init program", cases);
    prac_off         = env.cfg.prac_cfg;
    prac_off.prac_en = 0;

    // prac_en written in script cycle 9, so it applies from cycle 10. An Alert obliges by
    // prac_en in the cycle after its edge (R - 1).
    phy = fresh_phy();
    phy.set_prac(prac_off, 110);
    reset_script(phy, '{rfm}, '{10}, -1, -1);
    expect_caught("RFMab with no obligation in the first cycle of a prac_en clear",
                  "no Alert obligation open", cases);
    phy = fresh_phy();
    phy.set_prac(prac_off, LONG_AGO);
    phy.set_prac(env.cfg.prac_cfg, 110);
    reset_script(phy, '{rfm}, '{12}, -1, -1, '{10});
    expect_caught("RFMab for an Alert whose edge came the cycle before the prac_en write",
                  "no Alert obligation open", cases);
    phy = fresh_phy();
    phy.set_prac(prac_off, LONG_AGO);
    phy.set_prac(env.cfg.prac_cfg, 110);
    reset_script(phy, '{rfm}, '{12}, -1, -1, '{11});
    expect_clean("RFMab for an Alert whose edge is in the cycle of the prac_en write", cases);
    phy = fresh_phy();
    phy.set_prac(prac_off, LONG_AGO);
    phy.set_prac(env.cfg.prac_cfg, 110);
    reset_script(phy, '{}, '{}, -1, -1, '{11});
    expect_caught("no RFMab for an Alert whose edge is in the cycle of the prac_en write",
                  "no RFMab", cases);

    env.cfg.prac_cfg    = prac;
    env.cfg.maintenance = 0;
    park_selftest(cases);
    env.cfg.maintenance = maintenance;
    tmc_tb_log::capture = 0;
    tmc_tb_log::info($sformatf("checker self-test of DRAM reset and prac_en: %0d cases", cases));
  endfunction

  // Pins and APB writes for the park of the sequencer, seen by a fresh park tracker. Pin sc is
  // low from script cycle low_from[sc] through low_to[sc], and each write completes in its
  // script cycle. The PHY model starts parked, as after reset, with refresh enabled.
  function void park_script(tmc_tb_phy_model phy, tmc_phy_cmd_t slots[$], int cycles[$],
                            int low_from[NUM_SC], int low_to[NUM_SC], int write_cycles[$],
                            bit [11:0] write_addrs[$], bit [31:0] write_data[$]);
    tmc_tb_phy_model watched[$] = '{phy};
    tmc_tb_seq_park  park = new(watched);
    tb_dut_out_t     o;
    int              last = 0;
    foreach (cycles[i]) if (cycles[i] > last) last = cycles[i];
    foreach (write_cycles[i]) if (write_cycles[i] > last) last = write_cycles[i];
    phy.park(100);
    foreach (phy.devices[r]) phy.devices[r].start_refresh(100);
    for (int c = 0; c <= last + 40; c++) begin
      tmc_tb_apb_op op = null;
      o = '0;
      for (int sc = 0; sc < NUM_SC; sc++)
        o.dram_reset_n[sc] = !(c >= low_from[sc] && c <= low_to[sc]);
      foreach (write_cycles[i])
      if (write_cycles[i] == c) begin
        op = new(1, write_addrs[i], write_data[i]);
        op.done = 1;
      end
      foreach (slots[i]) if (cycles[i] == c) o.phy_cmd[phy.sc][is_column(slots[i].cmd)?0 : 1] = slots[i];
      park.observe(o, op, 100 + c);
      phy.observe(o, 100 + c, 0, 0);
    end
  endfunction

  // Refresh held through a park far longer than the postponement limit allows: at bring-up,
  // and on the subchannel whose pin stays high in a park through DRAM_RESET. The first tick
  // comes as after an enable written in the cycle after the cold_start write.
  function void park_selftest(ref int cases);
    tmc_ref_cfg_t refresh = env.cfg.ref_cfg;
    tmc_timing_t  timing = env.cfg.tim;
    tmc_phy_cmd_t ref_last = command(CMD_REFAB, 7, 0, 0, 0, 0);
    tmc_phy_cmd_t ref_first = command(CMD_REFAB, 0, 0, 0, 0, 0);
    tmc_phy_cmd_t mrw = mode_command(CMD_MRW, 8'h00, 8'h08);
    bit    [31:0] cold = 32'(1) << SEQ_CMD_COLD_START_LSB;
    int           first;
    int           start;
    int           again;
    env.cfg.ref_cfg.postpone_max = 1;
    env.cfg.ref_cfg.pullin_max   = 0;
    env.cfg.tim.t_refi           = 6243;
    first = tick_cycle(1, 0, -1);
    start = 10 + 3 * first;

    // bring-up: pins low until DRAM_RESET is set in cycle 4, cold_start in cycle start
    park_script(fresh_phy(), '{mrw, ref_last}, '{start + 2, start + 2 + first}, '{0, 0}, '{4, 4},
                '{4, start}, '{DRAM_RESET_OFFSET, SEQ_CMD_OFFSET}, '{32'h3, cold});
    expect_clean("MRW two cycles after the cold_start, REFab at the first tick after it", cases);
    park_script(fresh_phy(), '{ref_first}, '{start + 1 + first}, '{0, 0}, '{4, 4}, '{4, start},
                '{DRAM_RESET_OFFSET, SEQ_CMD_OFFSET}, '{32'h3, cold});
    expect_caught("REFab one cycle before the first tick after the cold_start", "pull-in limit",
                  cases);
    park_script(fresh_phy(), '{ref_first}, '{start + 4}, '{0, 0}, '{4, 4}, '{4, start},
                '{DRAM_RESET_OFFSET, SEQ_CMD_OFFSET}, '{32'h3, cold});
    expect_caught("REFab after a park of three tREFI, as if refresh had run while parked",
                  "pull-in limit", cases);
    park_script(fresh_phy(), '{mrw}, '{start + 1}, '{0, 0}, '{4, 4}, '{4, start},
                '{DRAM_RESET_OFFSET, SEQ_CMD_OFFSET}, '{32'h3, cold});
    expect_caught("MRW in the cycle after the cold_start write", "while the sequencer is parked",
                  cases);

    // DRAM_RESET clears bit 0 in cycle 20 and pin 0 falls in cycle 30, which parks subchannel 1
    // with its pin high. The reset is released in cycle 39 and cold_start follows in again.
    again = 50 + 3 * first;
    park_script(fresh_phy(1), '{ref_last}, '{again + 2 + first}, '{30, 0}, '{39, 4},
                '{4, 6, 20, 39, again},
                '{DRAM_RESET_OFFSET, SEQ_CMD_OFFSET, DRAM_RESET_OFFSET, DRAM_RESET_OFFSET,
                  SEQ_CMD_OFFSET}, '{32'h3, cold, 32'h2, 32'h3, cold});
    expect_clean("REFab to the subchannel with its pin high at the first tick after the park",
                 cases);
    park_script(fresh_phy(1), '{ref_first}, '{again + 4}, '{30, 0}, '{39, 4},
                '{4, 6, 20, 39, again},
                '{DRAM_RESET_OFFSET, SEQ_CMD_OFFSET, DRAM_RESET_OFFSET, DRAM_RESET_OFFSET,
                  SEQ_CMD_OFFSET}, '{32'h3, cold, 32'h2, 32'h3, cold});
    expect_caught("REFab right after a park with the pin high, as if refresh had run",
                  "pull-in limit", cases);

    env.cfg.ref_cfg = refresh;
    env.cfg.tim     = timing;
  endfunction
endclass
