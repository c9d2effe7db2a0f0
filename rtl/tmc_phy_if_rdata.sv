// Read tracking and burst assembly, with the PHY read timeout fence
//
// Every read on the PHY enters an in-flight queue with its tag, its DRAM address and the last
// cycle by which its burst must be complete. Valid UIs are compacted and appended to the burst
// being assembled, 16 to a burst, and a burst completes the read at the head of the queue. When
// the head misses its deadline, or the queue is about to overflow, we fence: every queued read
// then completes in order as fenced, one per cycle, and every later UI is dropped.
module tmc_phy_if_rdata
  import tmc_pkg::*;
#(
  parameter int DEPTH       = 32,
  // reads in flight at which we fence rather than risk an overflow
  parameter int FENCE_LEVEL = DEPTH - 8
) (
  input  logic                                    clk,
  input  logic                                    rst_n,
  input  logic       [    TIM_W-1:0]              i_cl,
  input  logic       [    TIM_W-1:0]              i_rd_lat,
  input  logic       [          7:0]              i_rd_window,
  // reads on the PHY this cycle
  input  logic       [NUM_SLOTS-1:0]              i_rd_valid,
  input  logic       [NUM_SLOTS-1:0][PHASE_W-1:0] i_rd_phase,
  input  tmc_tag_t   [NUM_SLOTS-1:0]              i_rd_tag,
  input  tmc_daddr_t [NUM_SLOTS-1:0]              i_rd_addr,
  // PHY read data
  input  logic       [   NUM_UI-1:0][   UI_W-1:0] i_rdata,
  input  logic       [   NUM_UI-1:0]              i_rdata_valid,
  // completed bursts
  output logic                                    o_valid,
  output tmc_tag_t                                o_tag,
  output tmc_daddr_t                              o_addr,
  output logic       [  BURST_W-1:0]              o_burst,
  output logic                                    o_fenced,
  output logic                                    o_fence,
  output logic                                    o_timeout,
  output logic                                    o_unexpected
);

  localparam int PTR_W = $clog2(DEPTH);
  localparam int CNT_W = $clog2(DEPTH + 1);
  localparam int UI_POS_W = $clog2(NUM_UI);
  localparam int UI_CNT_W = UI_POS_W + 1;
  localparam int END_W = TIM_W + 3;
  localparam int TS_W = 12;

  typedef logic [NUM_UI-1:0][UI_W-1:0] burst_t;

  typedef struct packed {
    tmc_tag_t        tag;
    tmc_daddr_t      addr;
    logic [TS_W-1:0] deadline;
  } entry_t;

  logic   [NUM_PHASES-1:0][   END_W-1:0] last_ui;
  logic   [NUM_PHASES-1:0][    TS_W-1:0] deadline_off_r;
  logic   [      TS_W-1:0]               now_r;

  entry_t [     DEPTH-1:0]               queue_r;
  logic   [     PTR_W-1:0]               rd_ptr_r;
  logic   [     PTR_W-1:0]               wr_ptr_r;
  logic   [     CNT_W-1:0]               count_r;

  burst_t                                part_r;
  logic   [  UI_POS_W-1:0]               part_count_r;
  logic                                  fence_r;

  logic   [           1:0]               pushes;
  logic                                  swap;
  entry_t [ NUM_SLOTS-1:0]               push_entry;
  logic   [    NUM_UI-1:0][UI_CNT_W-1:0] prefix;
  logic   [  UI_CNT_W-1:0]               arrived;
  burst_t                                packed_ui;
  burst_t                                rotated;
  burst_t                                current;
  logic   [    UI_CNT_W:0]               total;
  entry_t                                head;
  logic                                  head_valid;
  logic                                  next_valid;
  logic                                  complete;
  logic                                  late;
  logic                                  timeout;
  logic                                  overflow;
  logic                                  pop;
  logic                                  unexpected;
  logic   [  UI_POS_W-1:0]               part_count_nxt;

  function automatic logic [PTR_W-1:0] ptr_add(logic [PTR_W-1:0] ptr, int n);
    return PTR_W'(int'(ptr) + n);
  endfunction

  // deadline per phase: the cycle of the last UI at the programmed latency, plus the window
  always_comb begin
    for (int p = 0; p < NUM_PHASES; p++) begin
      last_ui[p] = END_W'(2 * p + NUM_UI - 1) + (END_W'(i_cl) << 1) + (END_W'(i_rd_lat) << 1);
    end
  end

  always_ff @(posedge clk) begin
    for (int p = 0; p < NUM_PHASES; p++) begin
      deadline_off_r[p] <= TS_W'(last_ui[p] >> UI_POS_W) + TS_W'(i_rd_window);
    end
  end

  // in-flight queue
  always_comb begin
    for (int s = 0; s < NUM_SLOTS; s++) begin
      push_entry[s].tag      = i_rd_tag[s];
      push_entry[s].addr     = i_rd_addr[s];
      push_entry[s].deadline = now_r + deadline_off_r[i_rd_phase[s]];
    end
    pushes     = 2'(i_rd_valid[0]) + 2'(i_rd_valid[1]);
    swap       = &i_rd_valid && i_rd_phase[1] < i_rd_phase[0];
    head       = queue_r[rd_ptr_r];
    head_valid = count_r != '0;
    next_valid = count_r > CNT_W'(1);
  end

  // compact the valid UIs, then rotate them behind the UIs already collected
  always_comb begin
    logic [UI_CNT_W-1:0] seen;
    seen = '0;
    for (int i = 0; i < NUM_UI; i++) begin
      prefix[i] = seen;
      seen      = seen + UI_CNT_W'(i_rdata_valid[i]);
    end
    arrived = seen;

    for (int j = 0; j < NUM_UI; j++) begin
      packed_ui[j] = '0;
      for (int i = j; i < NUM_UI; i++) begin
        if (i_rdata_valid[i] && prefix[i] == UI_CNT_W'(j)) begin
          packed_ui[j] = packed_ui[j] | i_rdata[i];
        end
      end
    end

    for (int u = 0; u < NUM_UI; u++) begin
      logic [UI_POS_W-1:0] source;
      source     = UI_POS_W'(u) - part_count_r;
      rotated[u] = packed_ui[source];
      current[u] = (UI_POS_W'(u) < part_count_r) ? part_r[u] : rotated[u];
    end
    total = (UI_CNT_W + 1)'(part_count_r) + (UI_CNT_W + 1)'(arrived);
  end

  // completion, timeout and fenced drain
  always_comb begin
    complete       = !fence_r && head_valid && total >= (UI_CNT_W + 1)'(NUM_UI);
    late           = (now_r - head.deadline) < TS_W'(1 << (TS_W - 1));
    overflow       = count_r >= CNT_W'(FENCE_LEVEL);
    timeout        = !fence_r && ((head_valid && late && !complete) || overflow);
    pop            = complete || (fence_r && head_valid);
    unexpected     = 1'b0;
    part_count_nxt = part_count_r;
    if (fence_r || timeout) begin
      part_count_nxt = '0;
    end else if (complete) begin
      part_count_nxt = next_valid ? UI_POS_W'(total - (UI_CNT_W + 1)'(NUM_UI)) : '0;
      unexpected     = !next_valid && total > (UI_CNT_W + 1)'(NUM_UI);
    end else if (head_valid) begin
      part_count_nxt = UI_POS_W'(total);
    end else begin
      unexpected = arrived != '0;
    end
  end

  always_ff @(posedge clk) begin
    // two reads in one cycle enter in CK order
    if (swap) begin
      queue_r[wr_ptr_r]             <= push_entry[1];
      queue_r[ptr_add(wr_ptr_r, 1)] <= push_entry[0];
    end else begin
      for (int s = 0; s < NUM_SLOTS; s++) begin
        if (i_rd_valid[s]) begin
          queue_r[ptr_add(wr_ptr_r, (s==1)?int'(i_rd_valid[0]) : 0)] <= push_entry[s];
        end
      end
    end
    part_r <= complete ? rotated : current;
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      now_r        <= '0;
      rd_ptr_r     <= '0;
      wr_ptr_r     <= '0;
      count_r      <= '0;
      part_count_r <= '0;
      fence_r      <= 1'b0;
    end else begin
      now_r        <= now_r + 1'b1;
      rd_ptr_r     <= ptr_add(rd_ptr_r, int'(pop));
      wr_ptr_r     <= ptr_add(wr_ptr_r, int'(pushes));
      count_r      <= count_r + CNT_W'(pushes) - CNT_W'(pop);
      part_count_r <= part_count_nxt;
      fence_r      <= fence_r || timeout;
    end
  end

  // outputs
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      o_valid      <= 1'b0;
      o_tag        <= '0;
      o_addr       <= '0;
      o_fenced     <= 1'b0;
      o_timeout    <= 1'b0;
      o_unexpected <= 1'b0;
    end else begin
      o_valid      <= pop;
      o_tag        <= head.tag;
      o_addr       <= head.addr;
      o_fenced     <= fence_r && pop;
      o_timeout    <= timeout;
      o_unexpected <= unexpected;
    end
  end

  always_ff @(posedge clk) begin
    o_burst <= fence_r ? '0 : current;
  end

  assign o_fence = fence_r;

`ifndef SYNTHESIS
  a_queue_no_overflow :
  assert property (@(posedge clk) disable iff (!rst_n)
    count_r + CNT_W'(pushes) - CNT_W'(pop) <= CNT_W'(DEPTH))
  else $error("in-flight read queue overflow");

  a_fence_sticky :
  assert property (@(posedge clk) disable iff (!rst_n) fence_r |=> fence_r)
  else $error("fence cleared without reset");

  // a column read and an MRR in one cycle would share the data bus within one burst
  a_one_read_per_cycle :
  assert property (@(posedge clk) disable iff (!rst_n) !(&i_rd_valid))
  else $error("two read bursts issued in one cycle");
`endif

endmodule
