// Types shared by the scheduler queues and its issue stage
package tmc_sched_pkg;
  import tmc_pkg::*;

  localparam int AGE_W = 16;
  localparam int RQ_CNT_W = RQ_IDX_W + 1;
  localparam int FWD_CNT_W = $clog2(FWD_DEPTH + 1);
  localparam int IDLE_W = 16;
  localparam int BATCH_W = 8;
  // commands before a batch change from which rows are opened for the next batch
  localparam int BATCH_LEAD = 8;
  // cycles without a candidate of the batch queue after which the batch changes
  localparam int STALL_W = 5;
  localparam int STALL_LIMIT = 16;

  // bank checks of stage 3: column candidate, row candidate, idle-close bank
  localparam int NUM_CHK = 3;
  localparam int CHK_COL = 0;
  localparam int CHK_ROW = 1;
  localparam int CHK_IDLE = 2;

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

  // only the bank fields are compared
  /* verilator lint_off UNUSEDSIGNAL */
  function automatic logic same_bank(tmc_sched_event_t ev, tmc_daddr_t addr);
    return ev.rank == addr.rank && ev.bg == addr.bg && ev.ba == addr.ba;
  endfunction
  /* verilator lint_on UNUSEDSIGNAL */

  // row-hit bit of an entry after one broadcast command
  function automatic logic event_hit(tmc_sched_event_t ev, tmc_daddr_t addr, logic hit);
    logic result;
    result = hit;
    if (ev.valid) begin
      unique case (ev.cmd)
        CMD_ACT: begin
          if (same_bank(ev, addr)) begin
            result = ev.row == addr.row;
          end
        end
        CMD_PREPB, CMD_RDA, CMD_WRA: begin
          if (same_bank(ev, addr)) begin
            result = 1'b0;
          end
        end
        CMD_PREAB, CMD_REFAB, CMD_RFMAB, CMD_SRE: begin
          if (ev.rank == addr.rank) begin
            result = 1'b0;
          end
        end
        default: ;
      endcase
    end
    return result;
  endfunction

  // commands after which a blocked PRE request of the bank is tried again
  function automatic logic event_unblock(tmc_sched_event_t ev, tmc_daddr_t addr);
    return ev.valid && (ev.cmd inside {CMD_ACT, CMD_PREPB, CMD_RD, CMD_RDA, CMD_WR, CMD_WRA}
      ? same_bank(ev, addr) : ev.rank == addr.rank);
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
