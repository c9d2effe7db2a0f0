// Types shared by the scheduler queues and its issue stage
package tmc_sched_pkg;
  import tmc_pkg::*;

  localparam int AGE_W = 16;
  localparam int RQ_CNT_W = RQ_IDX_W + 1;
  localparam int FWD_CNT_W = $clog2(FWD_DEPTH + 1);
  localparam int IDLE_W = 16;
  localparam int BATCH_W = 8;
  // cycles in which only the other queue is ready soon before a batch without a column command
  // gives way
  localparam int STALL_W = 5;
  localparam int STALL_LIMIT = 16;

  // bank checks of stage 3: the first and second column and row candidates, idle-close bank
  localparam int NUM_CHK = 5;
  localparam int CHK_COL = 0;
  localparam int CHK_ROW = 1;
  localparam int CHK_IDLE = 2;
  localparam int CHK_COL2 = 3;
  localparam int CHK_ROW2 = 4;

  // Stage 2 registers two candidates per slot, the second from the other half of the bank
  // groups. The half is bank-group bit HALF_BIT, so it splits 4 and 8 bank groups alike.
  localparam int NUM_CAND = 2;
  localparam int HALF_BIT = 0;

  // priority classes of stage 2, highest first
  typedef enum logic [1:0] {
    CLASS_AGED = 2'd3,
    CLASS_QOS  = 2'd2,
    CLASS_NORM = 2'd1,
    CLASS_NONE = 2'd0
  } tmc_class_e;

  typedef enum logic [1:0] {
    COL_RD  = 2'd0,
    COL_WR  = 2'd1,
    COL_FWD = 2'd2,
    COL_RMW = 2'd3
  } tmc_col_kind_e;

  // column candidate between stage 2 and stage 3
  typedef struct packed {
    logic                 valid;
    logic                 wq;
    tmc_col_kind_e        kind;
    logic [RQ_IDX_W-1:0]  idx;
    tmc_daddr_t           addr;
    logic [ROB_IDX_W-1:0] slot;
    logic [WQ_IDX_W-1:0]  tie;
    logic                 aged;
    logic                 scrub;
  } tmc_col_cand_t;

  // row candidate: ACT or PRE, chosen at issue from the live bank state
  typedef struct packed {
    logic                valid;
    logic                wq;
    logic [RQ_IDX_W-1:0] idx;
    tmc_daddr_t          addr;
    logic [PORT_W-1:0]   port;
    logic                scrub;
    tmc_class_e          prio;
  } tmc_row_cand_t;

  // stage 3 outcome for the column candidate
  typedef struct packed {
    logic                valid;
    logic                wq;
    tmc_col_kind_e       kind;
    logic [RQ_IDX_W-1:0] idx;
  } tmc_col_done_t;

  // one issued command, broadcast to the queues a cycle later
  typedef struct packed {
    logic                valid;
    tmc_cmd_e            cmd;
    logic [RANK_W-1:0]   rank;
    logic [BG_W-1:0]     bg;
    logic [BA_W-1:0]     ba;
    logic [ROW_W-1:0]    row;
    logic [WQ_IDX_W-1:0] wr_idx;
  } tmc_sched_event_t;

  // The two broadcast commands, decoded once per queue. The column slot only carries RD, RDA,
  // WR and WRA, so of its commands only an auto-precharge changes a row-hit bit.
  typedef struct packed {
    logic                  col_valid;
    logic                  col_close;
    logic [BANK_IDX_W-1:0] col_bank;
    logic                  wr_valid;
    logic [WQ_IDX_W-1:0]   wr_idx;
    logic                  row_valid;
    logic                  row_act;
    logic                  row_pre;
    logic                  row_rank_close;
    logic                  row_by_bank;
    logic [BANK_IDX_W-1:0] row_bank;
    logic [ROW_W-1:0]      row;
  } tmc_event_decode_t;

  function automatic tmc_event_decode_t event_decode(tmc_sched_event_t [NUM_SLOTS-1:0] ev);
    tmc_event_decode_t result;
    result.col_valid = ev[0].valid;
    result.col_close = ev[0].valid && ev[0].cmd inside {CMD_RDA, CMD_WRA};
    result.col_bank = {ev[0].rank, ev[0].bg, ev[0].ba};
    result.wr_valid = ev[0].valid && ev[0].cmd inside {CMD_WR, CMD_WRA};
    result.wr_idx = ev[0].wr_idx;
    result.row_valid = ev[1].valid;
    result.row_act = ev[1].valid && ev[1].cmd == CMD_ACT;
    result.row_pre = ev[1].valid && ev[1].cmd inside {CMD_PREPB, CMD_RDA, CMD_WRA};
    result.row_rank_close = ev[1].valid &&
      ev[1].cmd inside {CMD_PREAB, CMD_REFAB, CMD_RFMAB, CMD_SRE};
    result.row_by_bank = ev[1].cmd inside {CMD_ACT, CMD_PREPB, CMD_RD, CMD_RDA, CMD_WR, CMD_WRA};
    result.row_bank = {ev[1].rank, ev[1].bg, ev[1].ba};
    result.row = ev[1].row;
    return result;
  endfunction

  // each of the two functions below reads only part of the decoded commands
  /* verilator lint_off UNUSEDSIGNAL */

  // row-hit bit of a queued entry after both broadcast commands
  function automatic logic event_next_hit(tmc_event_decode_t ev, tmc_daddr_t addr, logic hit);
    logic [BANK_IDX_W-1:0] bank;
    logic                  result;
    bank   = bank_index(addr);
    result = hit && !(ev.col_close && ev.col_bank == bank);
    if (ev.row_act && ev.row_bank == bank) begin
      result = ev.row == addr.row;
    end else if ((ev.row_pre && ev.row_bank == bank) ||
                 (ev.row_rank_close && ev.row_bank[BANK_IDX_W-1-:RANK_W] == addr.rank)) begin
      result = 1'b0;
    end
    return result;
  endfunction

  // commands after which a blocked PRE request of the bank is tried again
  function automatic logic event_next_unblock(tmc_event_decode_t ev, tmc_daddr_t addr);
    logic [BANK_IDX_W-1:0] bank;
    bank = bank_index(addr);
    return (ev.col_valid && ev.col_bank == bank) || (ev.row_valid && (ev.row_by_bank ?
      ev.row_bank == bank : ev.row_bank[BANK_IDX_W-1-:RANK_W] == addr.rank));
  endfunction
  /* verilator lint_on UNUSEDSIGNAL */

  // Class select of stage 2: aged, high QoS, another bank group than the stage 3 candidates,
  // the rest. The write queue passes its vectors zero-extended and keeps the low WQ_DEPTH bits.
  function automatic logic [RQ_DEPTH-1:0] class_select(
    logic [RQ_DEPTH-1:0] base, logic [RQ_DEPTH-1:0] aged, logic [RQ_DEPTH-1:0] qos_high,
    logic [RQ_DEPTH-1:0] same_bg);
    if (|(base & aged)) begin
      return base & aged;
    end else if (|(base & qos_high)) begin
      return base & qos_high;
    end else if (|(base & ~same_bg)) begin
      return base & ~same_bg;
    end
    return base;
  endfunction

  function automatic tmc_class_e class_of(logic [RQ_DEPTH-1:0] base, logic [RQ_DEPTH-1:0] aged,
                                          logic [RQ_DEPTH-1:0] qos_high);
    if (|(base & aged)) begin
      return CLASS_AGED;
    end else if (|(base & qos_high)) begin
      return CLASS_QOS;
    end else if (|base) begin
      return CLASS_NORM;
    end
    return CLASS_NONE;
  endfunction

  // number of set bits of a bank vector
  function automatic logic [BANK_IDX_W:0] count_banks(logic [NUM_BANKS-1:0] banks);
    logic [BANK_IDX_W:0] result;
    result = '0;
    for (int b = 0; b < NUM_BANKS; b++) begin
      result += (BANK_IDX_W + 1)'(banks[b]);
    end
    return result;
  endfunction

  // first set bit as a one-hot vector
  function automatic logic [NUM_PHASES-1:0] first_phase(logic [NUM_PHASES-1:0] mask);
    logic [NUM_PHASES-1:0] result;
    result = '0;
    for (int p = NUM_PHASES - 1; p >= 0; p--) begin
      if (mask[p]) begin
        result    = '0;
        result[p] = 1'b1;
      end
    end
    return result;
  endfunction

  function automatic logic [PHASE_W-1:0] phase_index(logic [NUM_PHASES-1:0] onehot);
    logic [PHASE_W-1:0] result;
    result = '0;
    for (int p = 0; p < NUM_PHASES; p++) begin
      if (onehot[p]) begin
        result |= PHASE_W'(p);
      end
    end
    return result;
  endfunction

endpackage
