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
      bins maintenance = {[CMD_PREAB : CMD_SRX]};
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

  covergroup burst_cg with function sample (bit write, int burst, int size, int len, bit lock);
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
    kind_burst_cx: cross write_cp, burst_cp;
    burst_size_cx: cross burst_cp, size_cp;
  endgroup

  covergroup response_cg with function sample (bit write, int resp);
    write_cp: coverpoint write {bins read = {0}; bins write = {1};}
    resp_cp: coverpoint resp {bins okay = {0}; bins slverr = {2}; bins decerr = {3};}
    kind_resp_cx: cross write_cp, resp_cp;
  endgroup

  // where each Alert edge found a rank, and the debt at every refresh
  covergroup alert_cg with function sample (int acts, bit in_sequence, bit in_rfc, bit in_rfcsb,
                                            bit at_limit, int power);
    acts_cp: coverpoint acts {bins acts[] = {[0 : 3]};}
    sequence_cp: coverpoint in_sequence;
    rfc_cp: coverpoint in_rfc;
    rfcsb_cp: coverpoint in_rfcsb;
    limit_cp: coverpoint at_limit;
    power_cp: coverpoint power {bins awake = {0}; bins power_down = {1}; bins self_refresh = {2};}
  endgroup

  covergroup refresh_cg with function sample (int debt, bit same_bank, bit hot);
    debt_cp: coverpoint debt {
      bins pulled_in = {[-8 : -1]}; bins even = {0}; bins owed = {[1 : 3]}; bins limit = {[4 : 8]};
    }
    mode_cp: coverpoint same_bank;
    hot_cp: coverpoint hot;
    debt_mode_cx: cross debt_cp, mode_cp;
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
  endfunction

  function void sample_command(tmc_cmd_e kind, int phase, int slot, int rank, int group, int bank,
                               bit row_hit);
    command_cg.sample(int'(kind), phase, slot);
    if (kind inside {CMD_ACT, CMD_RD, CMD_RDA, CMD_WR, CMD_WRA, CMD_PREPB})
      bank_cg.sample(rank, group, bank, row_hit, is_column(kind));
  endfunction

  function void sample_alert(int acts, bit in_sequence, bit in_rfc, bit in_rfcsb, bit at_limit,
                            int power);
    alert_cg.sample(acts, in_sequence, in_rfc, in_rfcsb, at_limit, power);
  endfunction

  function void sample_refresh(int debt, bit same_bank, bit hot);
    refresh_cg.sample(debt, same_bank, hot);
  endfunction

  function void sample_occupancy(int port, int reads, int writes);
    occupancy_cg.sample(port, reads, writes);
  endfunction

  function void sample_event(tb_event_e kind);
    event_cg.sample(int'(kind));
  endfunction

  function void sample_burst(bit write, int burst, int size, int len, bit lock);
    burst_cg.sample(write, burst, size, len, lock);
  endfunction

  function void sample_response(bit write, int resp);
    response_cg.sample(write, resp);
  endfunction
endclass
