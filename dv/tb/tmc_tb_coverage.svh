// Functional coverage, read back from the coverage data file after the run
class tmc_tb_coverage;
  covergroup command_cg with function sample (int kind, int phase, int slot);
    command_cp: coverpoint kind {
      bins act = {CMD_ACT};
      bins rd = {CMD_RD};
      bins rda = {CMD_RDA};
      bins wr = {CMD_WR};
      bins wra = {CMD_WRA};
      bins prepb = {CMD_PREPB};
      bins preab = {CMD_PREAB};
      bins refab = {CMD_REFAB};
      bins refsb = {CMD_REFSB};
      bins rfmab = {CMD_RFMAB};
      bins mrw = {CMD_MRW};
      bins mrr = {CMD_MRR};
      bins mpc = {CMD_MPC};
      bins pde = {CMD_PDE};
      bins pdx = {CMD_PDX};
      bins sre = {CMD_SRE};
      bins srx = {CMD_SRX};
    }
    phase_cp: coverpoint phase {bins phase[] = {[0 : 7]};}
    slot_cp: coverpoint slot {bins slot[] = {0, 1};}
    command_phase_cx: cross command_cp, phase_cp;
  endgroup

  covergroup bank_cg with function sample (int rank, int group, int bank, bit row_hit, bit column);
    rank_cp: coverpoint rank {bins rank[] = {0, 1};}
    group_cp: coverpoint group {bins group[] = {[0 : 7]};}
    bank_cp: coverpoint bank {bins bank[] = {[0 : 3]};}
    group_bank_cx: cross group_cp, bank_cp;
    row_cp: coverpoint row_hit iff (column) {bins miss = {0}; bins hit = {1};}
  endgroup

  covergroup occupancy_cg with function sample (int port, int reads, int writes);
    port_cp: coverpoint port {bins port[] = {[0 : 3]};}
    reads_cp: coverpoint reads {
      bins none = {0};
      bins few = {[1 : 3]};
      bins some = {[4 : 15]};
      bins many = {[16 : 31]};
      bins full = {[32 : $]};
    }
    writes_cp: coverpoint writes {
      bins none = {0}; bins few = {[1 : 3]}; bins some = {[4 : 15]}; bins many = {[16 : $]};
    }
    port_reads_cx: cross port_cp, reads_cp;
  endgroup

  covergroup event_cg with function sample (int kind);
    event_cp: coverpoint kind {
      bins forward = {EVENT_FORWARD}; bins merge = {EVENT_MERGE}; bins rmw = {EVENT_RMW};
    }
  endgroup

  // one sample per programmed configuration
  covergroup config_cg with function sample (int ranks, int banks, bit x8, int page, bit fast,
                                             bit ecc);
    ranks_cp: coverpoint ranks {bins one = {1}; bins two = {2};}
    banks_cp: coverpoint banks {bins banks16 = {16}; bins banks32 = {32};}
    width_cp: coverpoint x8 {bins x4 = {0}; bins x8 = {1};}
    page_cp: coverpoint page {bins open = {0}; bins closed = {1}; bins adaptive = {2};}
    speed_cp: coverpoint fast {bins ddr5_3200 = {0}; bins ddr5_7600 = {1};}
    ecc_cp: coverpoint ecc {bins off = {0}; bins on = {1};}
    width_banks_cx: cross width_cp, banks_cp;
    width_ranks_cx: cross width_cp, ranks_cp;
  endgroup

  covergroup burst_cg with function sample (bit write, int burst, int size, int len, bit lock,
                                            bit narrow, bit unaligned, int qos_class);
    write_cp: coverpoint write {bins read = {0}; bins write = {1};}
    burst_cp: coverpoint burst {
      bins fixed = {0}; bins incr = {1}; bins wrap = {2}; bins reserved = {3};
    }
    size_cp: coverpoint size {bins size[] = {[0 : 5]}; bins illegal = {[6 : 7]};}
    len_cp: coverpoint len {
      bins single = {0};
      bins two = {1};
      bins short_burst = {[2 : 7]};
      bins long_burst = {[8 : 15]};
      bins longer = {[16 : 255]};
    }
    lock_cp: coverpoint lock;
    narrow_cp: coverpoint narrow {bins full = {0}; bins narrow = {1};}
    unaligned_cp: coverpoint unaligned {bins aligned = {0}; bins unaligned = {1};}
    qos_cp: coverpoint qos_class {bins class_[] = {[0 : 3]};}
    kind_burst_cx: cross write_cp, burst_cp;
    burst_size_cx: cross burst_cp, size_cp;
    kind_narrow_cx: cross write_cp, narrow_cp;
    kind_unaligned_cx: cross write_cp, unaligned_cp;
    kind_qos_cx: cross write_cp, qos_cp;
  endgroup

  // R or B valid held against a low ready
  covergroup backpressure_cg with function sample (int port, bit write);
    port_cp: coverpoint port {bins port[] = {[0 : 3]};}
    channel_cp: coverpoint write {bins r = {0}; bins b = {1};}
    port_channel_cx: cross port_cp, channel_cp;
  endgroup

  covergroup response_cg with function sample (bit write, int resp);
    write_cp: coverpoint write {bins read = {0}; bins write = {1};}
    resp_cp: coverpoint resp {bins okay = {0}; bins slverr = {2}; bins decerr = {3};}
    kind_resp_cx: cross write_cp, resp_cp;
  endgroup

  // where each Alert edge found a rank, and the debt at every refresh
  covergroup alert_cg with function sample (int acts, bit in_sequence, bit in_rfc, bit in_rfcsb,
                                            bit at_limit, int power, int limit, bit in_clock_change);
    acts_cp: coverpoint acts {bins acts[] = {[0 : 3]};}
    // ACTs already taken in the open window, per programmed ACT limit
    window_cp: coverpoint 4 * limit + acts {
      bins limit0_acts0 = {0};
      bins limit1_acts0 = {4};
      bins limit1_acts1 = {5};
      bins limit2_acts0 = {8};
      bins limit2_acts1 = {9};
      bins limit2_acts2 = {10};
      bins limit3_acts0 = {12};
      bins limit3_acts1 = {13};
      bins limit3_acts2 = {14};
      bins limit3_acts3 = {15};
    }
    clock_change_cp: coverpoint in_clock_change;
    sequence_cp: coverpoint in_sequence;
    rfc_cp: coverpoint in_rfc;
    rfcsb_cp: coverpoint in_rfcsb;
    limit_cp: coverpoint at_limit;
    power_cp: coverpoint power {bins awake = {0}; bins power_down = {1}; bins self_refresh = {2};}
  endgroup

  // Debt of the rank at each REF, taken before the REF and any tick of its cycle count. A REF at
  // the postponement limit is the urgent one, and a REF at one above the pull-in limit is the
  // last one that pull-in allows.
  covergroup refresh_cg with function sample (int debt, bit same_bank, bit hot, int pullin,
                                              int postpone);
    // offset by 8 because Verilator makes no bins of a negative range
    debt_cp: coverpoint debt + 8 {
      bins minus8 = {0};
      bins minus7 = {1};
      bins minus6 = {2};
      bins minus5 = {3};
      bins minus4 = {4};
      bins minus3 = {5};
      bins minus2 = {6};
      bins minus1 = {7};
      bins zero = {8};
      bins plus1 = {9};
      bins plus2 = {10};
      bins plus3 = {11};
      bins plus4 = {12};
      bins plus5 = {13};
      bins plus6 = {14};
      bins plus7 = {15};
    }
    edge_cp: coverpoint (debt >= postpone) ? 2 : (debt <= 1 - pullin) ? 0 : 1 {
      bins pullin_limit = {0}; bins between = {1}; bins postpone_limit = {2};
    }
    mode_cp: coverpoint same_bank {bins refab = {0}; bins refsb = {1};}
    hot_cp: coverpoint hot {bins normal = {0}; bins doubled = {1};}
    edge_mode_cx: cross edge_cp, mode_cp;
    mode_hot_cx: cross mode_cp, hot_cp;
  endgroup

  // power commands per rank and the clock change in self-refresh
  covergroup power_cg with function sample (int transition);
    transition_cp: coverpoint transition {
      bins pde_rank0 = {0};
      bins pde_rank1 = {1};
      bins pdx_rank0 = {2};
      bins pdx_rank1 = {3};
      bins sre_rank0 = {4};
      bins sre_rank1 = {5};
      bins srx_rank0 = {6};
      bins srx_rank1 = {7};
      bins clock_change = {8};
    }
  endgroup

  // read bursts as the device returns them, decoded by the testbench decoder
  covergroup ecc_cg with function sample (int outcome);
    outcome_cp: coverpoint outcome {
      bins x4_clean = {0};
      bins x4_ce_device[] = {[1 : 10]};
      bins x4_ue = {20};
      bins x4_poison = {21};
      bins x8_clean = {32};
      bins x8_ce_device[] = {[33 : 37]};
      bins x8_ue = {52};
      bins x8_poison = {53};
    }
  endgroup

  // error records read back, by kind and by whether a scrub read found them
  covergroup ras_record_cg with function sample (int kind, bit scrub);
    kind_cp: coverpoint kind {bins ce = {1}; bins ue = {2}; bins poison = {3};}
    source_cp: coverpoint scrub {bins demand = {0}; bins scrub = {1};}
    kind_source_cx: cross kind_cp, source_cp;
  endgroup

  function new();
    alert_cg     = new();
    refresh_cg   = new();
    command_cg   = new();
    bank_cg      = new();
    occupancy_cg = new();
    event_cg     = new();
    burst_cg     = new();
    response_cg  = new();
    config_cg    = new();
    backpressure_cg = new();
    power_cg     = new();
    ecc_cg       = new();
    ras_record_cg = new();
  endfunction

  function void sample_command(tmc_cmd_e kind, int phase, int slot, int rank, int group, int bank,
                               bit row_hit);
    command_cg.sample(int'(kind), phase, slot);
    if (kind inside {CMD_ACT, CMD_RD, CMD_RDA, CMD_WR, CMD_WRA, CMD_PREPB})
      bank_cg.sample(rank, group, bank, row_hit, is_column(kind));
  endfunction

  function void sample_alert(int acts, bit in_sequence, bit in_rfc, bit in_rfcsb, bit at_limit,
                            int power, int limit, bit in_clock_change);
    alert_cg.sample(acts, in_sequence, in_rfc, in_rfcsb, at_limit, power, limit, in_clock_change);
  endfunction

  function void sample_refresh(int debt, bit same_bank, bit hot, int pullin, int postpone);
    refresh_cg.sample(debt, same_bank, hot, pullin, postpone);
  endfunction

  function void sample_config(int ranks, int banks, bit x8, int page, bit fast, bit ecc);
    config_cg.sample(ranks, banks, x8, page, fast, ecc);
  endfunction

  function void sample_backpressure(int port, bit write);
    backpressure_cg.sample(port, write);
  endfunction

  function void sample_power(tmc_cmd_e kind, int rank);
    case (kind)
      CMD_PDE: power_cg.sample(rank);
      CMD_PDX: power_cg.sample(2 + rank);
      CMD_SRE: power_cg.sample(4 + rank);
      CMD_SRX: power_cg.sample(6 + rank);
      default: ;
    endcase
  endfunction

  function void sample_clock_change();
    power_cg.sample(8);
  endfunction

  // device is the failed x4 device or x8 device of a corrected burst
  function void sample_ecc(bit x8, tb_ecc_result_e result, int device);
    int base = x8 ? 32 : 0;
    case (result)
      ECC_RESULT_CLEAN:         ecc_cg.sample(base);
      ECC_RESULT_CORRECTED:     ecc_cg.sample(base + 1 + device);
      ECC_RESULT_UNCORRECTABLE: ecc_cg.sample(base + 20);
      default:                  ecc_cg.sample(base + 21);
    endcase
  endfunction

  function void sample_ras_record(int kind, bit scrub);
    ras_record_cg.sample(kind, scrub);
  endfunction

  function void sample_occupancy(int port, int reads, int writes);
    occupancy_cg.sample(port, reads, writes);
  endfunction

  function void sample_event(tb_event_e kind);
    event_cg.sample(int'(kind));
  endfunction

  function void sample_burst(bit write, int burst, int size, int len, bit lock, bit unaligned,
                            int qos_class);
    burst_cg.sample(write, burst, size, len, lock, size < 5, unaligned, qos_class);
  endfunction

  function void sample_response(bit write, int resp);
    response_cg.sample(write, resp);
  endfunction
endclass
