// Timer widths, delay table indices and helpers of the timing engine
package tmc_timing_pkg;
  import tmc_pkg::*;

  // remaining CK to the earliest legal CK, counted from phase 0 of the current cycle
  localparam int CNT_W = 14;
  localparam int DLY_W = 16;
  localparam int BURST_CK = 8;

  // a command is "soon" when it is legal at phase 7 of the cycle after next
  localparam int SOON_CK = 3 * NUM_PHASES - 1;

  localparam int NUM_BGS_PER_RANK = 1 << BG_W;
  localparam int NUM_BAS = 1 << BA_W;

  // legal phases in the coming cycle and the soon bit
  typedef struct packed {
    logic                  soon;
    logic [NUM_PHASES-1:0] mask;
  } tmc_legal_t;

  localparam tmc_legal_t LEGAL_ALL = '1;

  // reload tables, one per derived delay
  typedef enum logic [5:0] {
    DLY_RC,
    DLY_RP,
    DLY_RDA_ACT,
    DLY_WRA_ACT,
    DLY_RFCSB,
    DLY_REFSBRD,
    DLY_RCD,
    DLY_RAS,
    DLY_RTP,
    DLY_WR_PRE,
    DLY_RRD_S,
    DLY_RRD_L,
    DLY_FAW,
    DLY_CCD_S,
    DLY_CCD_L,
    DLY_CCD_L_WR,
    DLY_WTR_S,
    DLY_WTR_L,
    DLY_RR_RANK,
    DLY_WTR_RANK,
    DLY_RTW,
    DLY_RTW_RANK,
    DLY_MRD,
    DLY_MRR,
    DLY_MRW,
    DLY_XP,
    DLY_XS,
    DLY_CPDED,
    DLY_RFC,
    DLY_RFM,
    DLY_QUIET,
    DLY_QUIET_RDA,
    DLY_QUIET_WRA,
    DLY_RDPDEN,
    DLY_WRPDEN
  } tmc_delay_e;

  localparam int NUM_DELAYS = int'(DLY_WRPDEN) + 1;

  typedef logic [NUM_DELAYS-1:0][NUM_PHASES-1:0][CNT_W-1:0] tmc_reload_t;

  // the reload one slot applies to one timer
  typedef struct packed {
    logic             load;
    logic [CNT_W-1:0] value;
    tmc_legal_t       legal;
  } tmc_reload_pick_t;
  typedef tmc_legal_t [NUM_DELAYS-1:0][NUM_PHASES-1:0] tmc_reload_legal_t;

  // one issued command, decoded once per slot
  typedef struct packed {
    logic              act;
    logic              rd;
    logic              rda;
    logic              wr;
    logic              wra;
    logic              prepb;
    logic              preab;
    logic              refab;
    logic              refsb;
    logic              rfm;
    logic              mrw;
    logic              mrr;
    logic              mpc;
    logic              pde;
    logic              pdx;
    logic              sre;
    logic              srx;
    logic [RANK_W-1:0] rank;
    logic [BG_W-1:0]   bg;
    logic [BA_W-1:0]   ba;
  } tmc_decoded_t;

  function automatic tmc_legal_t legal_of(logic [CNT_W-1:0] count);
    tmc_legal_t legal;
    for (int q = 0; q < NUM_PHASES; q++) begin
      legal.mask[q] = count <= CNT_W'(q);
    end
    legal.soon = count <= CNT_W'(SOON_CK);
    return legal;
  endfunction

  // one cycle later: eight CK less, never below zero
  function automatic logic [CNT_W-1:0] count_after_cycle(logic [CNT_W-1:0] count);
    return (count > CNT_W'(NUM_PHASES)) ? count - CNT_W'(NUM_PHASES) : '0;
  endfunction

  // verilator lint_off UNUSEDSIGNAL
  // row, column and mode register fields do not affect timing
  function automatic tmc_decoded_t decode(tmc_phy_cmd_t cmd);
    tmc_decoded_t dec;
    dec       = '0;
    dec.rank  = cmd.rank;
    dec.bg    = cmd.bg;
    dec.ba    = cmd.ba;
    dec.act   = cmd.valid && cmd.cmd == CMD_ACT;
    dec.rd    = cmd.valid && cmd.cmd inside {CMD_RD, CMD_RDA};
    dec.rda   = cmd.valid && cmd.cmd == CMD_RDA;
    dec.wr    = cmd.valid && cmd.cmd inside {CMD_WR, CMD_WRA};
    dec.wra   = cmd.valid && cmd.cmd == CMD_WRA;
    dec.prepb = cmd.valid && cmd.cmd == CMD_PREPB;
    dec.preab = cmd.valid && cmd.cmd == CMD_PREAB;
    dec.refab = cmd.valid && cmd.cmd == CMD_REFAB;
    dec.refsb = cmd.valid && cmd.cmd == CMD_REFSB;
    dec.rfm   = cmd.valid && cmd.cmd == CMD_RFMAB;
    dec.mrw   = cmd.valid && cmd.cmd == CMD_MRW;
    dec.mrr   = cmd.valid && cmd.cmd == CMD_MRR;
    dec.mpc   = cmd.valid && cmd.cmd == CMD_MPC;
    dec.pde   = cmd.valid && cmd.cmd == CMD_PDE;
    dec.pdx   = cmd.valid && cmd.cmd == CMD_PDX;
    dec.sre   = cmd.valid && cmd.cmd == CMD_SRE;
    dec.srx   = cmd.valid && cmd.cmd == CMD_SRX;
    return dec;
  endfunction
  // verilator lint_on UNUSEDSIGNAL

endpackage
