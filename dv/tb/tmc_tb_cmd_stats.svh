// Command statistics of a test: activations per column command, wasted precharges, turnarounds
class tmc_tb_cmd_stats;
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
    reset_banks();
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

  function void command(int sc, tmc_phy_cmd_t cmd, longint t);
    int b = int'({cmd.rank, cmd.bg, cmd.ba});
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
endclass
