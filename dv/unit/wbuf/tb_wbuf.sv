// Unit testbench of the write buffer against a byte-level model of the write queue's lines
module tb_wbuf;
  import tmc_pkg::*;

  localparam int MAX_ERRORS = 20;
  localparam int WATCHDOG_CYCLES = 400_000;
  localparam int READ_LATENCY = 2;

  typedef logic [LINE_BYTES-1:0][7:0] line_t;

  // the inputs of one cycle
  typedef struct {
    bit                 ins_valid;
    bit [WQ_IDX_W-1:0]  ins_idx;
    bit                 ins_merge;
    line_t              ins_data;
    bit [MASK_W-1:0]    ins_mask;
    bit                 fill_valid;
    bit [WQ_IDX_W-1:0]  fill_idx;
    line_t              fill_data;
    bit                 fill_poison;
    bit                 rd_valid;
    bit [WQ_IDX_W-1:0]  rd_idx;
    bit                 rd_fwd;
    bit [ROB_IDX_W-1:0] rd_slot;
  } plan_t;

  // a read waiting for its data
  typedef struct {
    int                 due;
    bit                 fwd;
    bit [ROB_IDX_W-1:0] slot;
    bit [WQ_IDX_W-1:0]  idx;
    line_t              line;
    bit                 poison;
  } read_expect_t;

  typedef enum int {
    ENTRY_FREE,
    ENTRY_OPEN,
    ENTRY_CLOSED
  } entry_state_e;

  // Reference model of the 32 lines as the write queue sees them. A write is visible in its
  // insert cycle, a fill fills the bytes that no write has set before its cycle, and a write of
  // the same cycle wins. A read returns the line as it is at the end of its request cycle.
  class wbuf_model;
    line_t                line     [WQ_DEPTH];
    bit    [   MASK_W-1:0] mask     [WQ_DEPTH];
    bit                   poison   [WQ_DEPTH];
    entry_state_e         state    [WQ_DEPTH];
    bit                   fill_wait[WQ_DEPTH];
    int                   free_at  [WQ_DEPTH];
    read_expect_t         reads    [$];
    int                   cycle;
    int                   errors;

    function new();
      reset();
    endfunction

    function void reset();
      for (int e = 0; e < WQ_DEPTH; e++) begin
        mask[e]      = '0;
        poison[e]    = 1'b0;
        state[e]     = ENTRY_FREE;
        fill_wait[e] = 1'b0;
        free_at[e]   = 0;
      end
      reads.delete();
    endfunction

    function bit is_full(int e);
      return &mask[e];
    endfunction

    function bit can_alloc(int e);
      return state[e] == ENTRY_FREE && cycle >= free_at[e];
    endfunction

    function bit can_merge(int e);
      return state[e] == ENTRY_OPEN;
    endfunction

    function bit can_read(int e, bit fwd);
      return state[e] == ENTRY_OPEN && is_full(e) && !fill_wait[e] && !(fwd && poison[e]);
    endfunction

    function void fail(string msg);
      errors++;
      $display("ERROR cycle %0d: %s", cycle, msg);
    endfunction

    // legality of a plan under the write queue's rules
    function void check_plan(plan_t p);
      if (p.ins_valid && !p.ins_merge && !can_alloc(p.ins_idx)) fail("test allocates a busy entry");
      if (p.ins_valid && p.ins_merge && !can_merge(p.ins_idx)) fail("test merges a closed entry");
      if (p.fill_valid && !fill_wait[p.fill_idx]) fail("test fills an entry without RMW read");
      if (p.rd_valid && !can_read(p.rd_idx, p.rd_fwd)) fail("test reads an entry not ready");
    endfunction

    // one clock edge with the inputs of the cycle that ends
    function void step(plan_t p);
      check_plan(p);

      if (p.fill_valid) begin
        int e = p.fill_idx;
        for (int b = 0; b < LINE_BYTES; b++) begin
          if (!mask[e][b]) line[e][b] = p.fill_data[b];
        end
        poison[e]    = p.fill_poison && !is_full(e);
        mask[e]      = '1;
        fill_wait[e] = 1'b0;
      end

      if (p.ins_valid) begin
        int e = p.ins_idx;
        for (int b = 0; b < LINE_BYTES; b++) begin
          if (p.ins_mask[b]) line[e][b] = p.ins_data[b];
        end
        if (p.ins_merge) begin
          mask[e] |= p.ins_mask;
          if (&p.ins_mask) poison[e] = 1'b0;
        end else begin
          mask[e]   = p.ins_mask;
          poison[e] = 1'b0;
          state[e]  = ENTRY_OPEN;
        end
      end

      if (p.rd_valid) begin
        read_expect_t r;
        r.due      = cycle + READ_LATENCY;
        r.fwd      = p.rd_fwd;
        r.slot     = p.rd_slot;
        r.idx      = p.rd_idx;
        r.line     = line[p.rd_idx];
        r.poison   = poison[p.rd_idx];
        reads.push_back(r);
        if (!p.rd_fwd) begin
          state[p.rd_idx]   = ENTRY_CLOSED;
          free_at[p.rd_idx] = cycle + READ_LATENCY;
        end
      end

      for (int e = 0; e < WQ_DEPTH; e++) begin
        if (state[e] == ENTRY_CLOSED && cycle + 1 >= free_at[e]) state[e] = ENTRY_FREE;
      end
    endfunction

    // the read port in the cycle now starting, checked against what the buffer shows
    function int check_read(bit valid, bit fwd, bit [ROB_IDX_W-1:0] slot, line_t data,
                            bit poison_out);
      if (reads.size() == 0 || reads[0].due != cycle) begin
        if (valid) fail("read data without a request");
        return 0;
      end
      begin
        read_expect_t r = reads.pop_front();
        bit ok_line;
        if (!valid) begin
          fail($sformatf("read of entry %0d did not return", r.idx));
          return 0;
        end
        ok_line = data == r.line;
        if (!ok_line) begin
          for (int b = 0; b < LINE_BYTES; b++) begin
            if (data[b] != r.line[b]) begin
              $display("  entry %0d byte %0d: got %02x, expected %02x", r.idx, b, data[b],
                       r.line[b]);
            end
          end
          fail($sformatf("read of entry %0d returned wrong data", r.idx));
        end
        if (fwd != r.fwd || slot != r.slot) fail("read returned the wrong forward flag or slot");
        if (poison_out != r.poison) fail($sformatf("read of entry %0d: poison %0d, expected %0d",
                                                   r.idx, poison_out, r.poison));
      end
      return 1;
    endfunction
  endclass

  logic                 clk;
  logic                 rst_n;
  logic                 ins_valid;
  logic [ WQ_IDX_W-1:0] ins_idx;
  logic                 ins_merge;
  logic [   LINE_W-1:0] ins_data;
  logic [   MASK_W-1:0] ins_mask;
  logic                 fill_valid;
  logic [ WQ_IDX_W-1:0] fill_idx;
  logic [   LINE_W-1:0] fill_data;
  logic                 fill_poison;
  logic                 rd_valid;
  logic [ WQ_IDX_W-1:0] rd_idx;
  logic                 rd_fwd;
  logic [ROB_IDX_W-1:0] rd_slot;
  logic                 out_valid;
  logic                 out_fwd;
  logic [ROB_IDX_W-1:0] out_slot;
  logic [   LINE_W-1:0] out_data;
  logic                 out_poison;
  logic [ WQ_DEPTH-1:0] full;
  logic                 ins_hold;
  logic                 rd_hold;

  tmc_wbuf dut (
    .clk          (clk),
    .rst_n        (rst_n),
    .i_ins_valid  (ins_valid),
    .i_ins_idx    (ins_idx),
    .i_ins_merge  (ins_merge),
    .i_ins_data   (ins_data),
    .i_ins_mask   (ins_mask),
    .i_fill_valid (fill_valid),
    .i_fill_idx   (fill_idx),
    .i_fill_data  (fill_data),
    .i_fill_poison(fill_poison),
    .i_rd_valid   (rd_valid),
    .i_rd_idx     (rd_idx),
    .i_rd_fwd     (rd_fwd),
    .i_rd_slot    (rd_slot),
    .o_rd_valid   (out_valid),
    .o_rd_fwd     (out_fwd),
    .o_rd_slot    (out_slot),
    .o_rd_data    (out_data),
    .o_rd_poison  (out_poison),
    .o_full       (full),
    .o_ins_hold   (ins_hold),
    .o_rd_hold    (rd_hold)
  );

  wbuf_model model;
  plan_t     cur;
  int        cycle;
  int        reads_checked;
  int        hold_cycles;
  int        rd_hold_cycles;
  int        slot_counter;
  int        fill_due   [WQ_DEPTH];
  int        fill_count;
  int        merge_count;
  plan_t     last;
  // races seen, each on one entry: merge and read in one cycle, merge then read, read then
  // merge, merge and fill in one cycle, merge then fill
  int        race_merge_read;
  int        race_merge_then_read;
  int        race_read_merge;
  int        race_fill_merge;
  int        race_merge_fill;

  initial clk = 1'b0;
  always #5 clk = ~clk;

  // drive the plan of the current cycle
  always_comb begin
    ins_valid   = cur.ins_valid;
    ins_idx     = cur.ins_idx;
    ins_merge   = cur.ins_merge;
    ins_data    = cur.ins_data;
    ins_mask    = cur.ins_mask;
    fill_valid  = cur.fill_valid;
    fill_idx    = cur.fill_idx;
    fill_data   = cur.fill_data;
    fill_poison = cur.fill_poison;
    rd_valid    = cur.rd_valid;
    rd_idx      = cur.rd_idx;
    rd_fwd      = cur.rd_fwd;
    rd_slot     = cur.rd_slot;
  end

  // model update on the edge, output check in the middle of the cycle
  always @(posedge clk) begin
    if (!rst_n) begin
      model.reset();
      for (int e = 0; e < WQ_DEPTH; e++) fill_due[e] = -1;
    end else begin
      model.step(cur);
      if (cur.fill_valid) fill_count++;
      if (cur.ins_valid && cur.ins_merge) begin
        merge_count++;
        if (cur.rd_valid && cur.rd_idx == cur.ins_idx) race_merge_read++;
        if (last.rd_valid && last.rd_idx == cur.ins_idx) race_read_merge++;
        if (cur.fill_valid && cur.fill_idx == cur.ins_idx) race_fill_merge++;
      end
      if (cur.rd_valid && last.ins_valid && last.ins_merge && last.ins_idx == cur.rd_idx) begin
        race_merge_then_read++;
      end
      if (cur.fill_valid && last.ins_valid && last.ins_merge && last.ins_idx == cur.fill_idx) begin
        race_merge_fill++;
      end
    end
    last = rst_n ? cur : idle();
    cycle++;
    model.cycle = cycle;
  end

  always @(negedge clk) begin
    if (rst_n) begin
      reads_checked += model.check_read(out_valid, out_fwd, out_slot, out_data, out_poison);
      if (ins_hold) hold_cycles++;
      if (rd_hold) rd_hold_cycles++;
    end
    if (model.errors >= MAX_ERRORS) begin
      $display("TEST FAILED: too many errors");
      $finish;
    end
  end

  // stimulus helpers
  function automatic line_t rand_line();
    line_t l;
    for (int b = 0; b < LINE_BYTES; b++) l[b] = 8'($urandom);
    return l;
  endfunction

  function automatic logic [MASK_W-1:0] rand_mask(int pct_full);
    logic [MASK_W-1:0] m;
    if ($urandom_range(99) < pct_full) return '1;
    m = {$urandom, $urandom};
    case ($urandom_range(3))
      0: m = MASK_W'(32'hFFFF_FFFF) << (32 * $urandom_range(1));
      1: m = MASK_W'(8'hFF) << (8 * $urandom_range(7));
      default: ;
    endcase
    return m == '1 ? {1'b0, m[MASK_W-2:0]} : m;
  endfunction

  function automatic plan_t idle();
    plan_t p;
    p = '{default: '0};
    return p;
  endfunction

  function automatic plan_t with_alloc(plan_t p, int e, logic [MASK_W-1:0] m);
    p.ins_valid = 1'b1;
    p.ins_idx   = e;
    p.ins_merge = 1'b0;
    p.ins_data  = rand_line();
    p.ins_mask  = m;
    return p;
  endfunction

  function automatic plan_t with_merge(plan_t p, int e, logic [MASK_W-1:0] m);
    p.ins_valid = 1'b1;
    p.ins_idx   = e;
    p.ins_merge = 1'b1;
    p.ins_data  = rand_line();
    p.ins_mask  = m;
    return p;
  endfunction

  function automatic plan_t with_fill(plan_t p, int e, bit poison);
    p.fill_valid  = 1'b1;
    p.fill_idx    = e;
    p.fill_data   = rand_line();
    p.fill_poison = poison;
    return p;
  endfunction

  function automatic plan_t with_read(plan_t p, int e, bit fwd);
    p.rd_valid = 1'b1;
    p.rd_idx   = e;
    p.rd_fwd   = fwd;
    p.rd_slot  = ROB_IDX_W'(slot_counter++);
    return p;
  endfunction

  // Apply one cycle's plan. An insert or a read waits while the buffer holds it, as the
  // scheduler would, and the rest of the plan waits with it.
  task automatic run(plan_t p);
    while ((ins_hold && p.ins_valid) || (rd_hold && p.rd_valid)) begin
      cur = idle();
      @(posedge clk);
      #1;
    end
    cur = p;
    @(posedge clk);
    #1;
    cur = idle();
  endtask

  task automatic run_idle(int n);
    repeat (n) run(idle());
  endtask

  task automatic do_reset(int n);
    cur   = idle();
    rst_n = 1'b0;
    repeat (n) @(posedge clk);
    #1;
    rst_n = 1'b1;
  endtask

  // the RMW read of a partial entry: the fill is expected later
  task automatic start_rmw(int e);
    model.fill_wait[e] = 1'b1;
  endtask

  // let every read return
  task automatic drain();
    run_idle(READ_LATENCY + 2);
  endtask

  // A merge at cycle 0 and a read of the same entry at cycle d, with a few merges to other
  // entries just before, so that the merge's RMW read lands at different points.
  task automatic merge_read_case(bit fwd, int d, int others);
    plan_t sched[int];
    int e = 3, first = -3;
    int other[3] = '{10, 11, 12};
    run(with_alloc(idle(), e, '1));
    foreach (other[k]) run(with_alloc(idle(), other[k], '1));
    run_idle(2);
    for (int t = first; t <= 4; t++) sched[t] = idle();
    for (int k = 0; k < others; k++) sched[-others+k] = with_merge(sched[-others+k], other[k],
                                                                     rand_mask(0));
    sched[0] = with_merge(sched[0], e, rand_mask(20));
    if (fwd) begin
      sched[d] = with_read(sched[d], e, 1'b1);
      if (d <= 2) sched[d+1] = with_merge(sched[d+1], e, rand_mask(0));
      if (d <= 1) sched[d+2] = with_read(sched[d+2], e, 1'b1);
    end else begin
      sched[d] = with_read(sched[d], e, 1'b0);
    end
    for (int t = first; t <= 4; t++) run(sched[t]);
    drain();
    // the freed entry is reused at once, and the others are closed
    if (!fwd) begin
      run(with_alloc(idle(), e, rand_mask(50)));
      run(with_merge(idle(), e, '1));
      run(with_read(idle(), e, 1'b0));
    end else begin
      run(with_read(idle(), e, 1'b0));
    end
    foreach (other[k]) run(with_read(idle(), other[k], 1'b0));
    drain();
  endtask

  // A fill at cycle 0 and a host merge to the same entry at cycle d, then reads right after.
  task automatic fill_race_case(int d, bit poison, int read_gap, bit fwd);
    plan_t sched[int];
    int e = 7;
    run(with_alloc(idle(), e, rand_mask(0)));
    start_rmw(e);
    run_idle(1);
    for (int t = -3; t <= 6; t++) sched[t] = idle();
    sched[0] = with_fill(sched[0], e, poison);
    sched[d] = with_merge(sched[d], e, rand_mask(0));
    if (d < 0) sched[d+1] = with_merge(sched[d+1], e, rand_mask(0));
    sched[(d > 0 ? d : 0) + read_gap] = with_read(sched[(d > 0 ? d : 0) + read_gap], e,
                                                  fwd && !poison);
    for (int t = -3; t <= 6; t++) begin
      if (!sched[t].rd_valid || model.can_read(e, sched[t].rd_fwd)) run(sched[t]);
      else run(idle());
    end
    drain();
    if (model.state[e] == ENTRY_OPEN) begin
      run(with_read(idle(), e, 1'b0));
      drain();
    end
  endtask

  // merges into one entry in consecutive cycles, with forwards inside the run
  task automatic merge_burst_case(int n, bit partial, int read_at);
    int e = 20;
    run(with_alloc(idle(), e, partial ? rand_mask(0) : '1));
    if (partial) start_rmw(e);
    for (int t = 0; t < n; t++) begin
      plan_t p = with_merge(idle(), e, rand_mask(10));
      if (partial && t == n / 2) p = with_fill(p, e, 1'b0);
      if (t >= read_at && model.can_read(e, 1'b1)) p = with_read(p, e, 1'b1);
      run(p);
    end
    if (model.fill_wait[e]) run(with_fill(idle(), e, 1'b0));
    run(with_read(idle(), e, 1'b1));
    run(with_read(idle(), e, 1'b0));
    drain();
  endtask

  // a stream of forwards of one entry while merges keep landing in it
  task automatic forward_stream_case(int gap);
    int e = 5;
    run(with_alloc(idle(), e, '1));
    for (int t = 0; t < 24; t++) begin
      plan_t p = idle();
      if (t % gap == 0) p = with_merge(p, e, rand_mask(5));
      p = with_read(p, e, 1'b1);
      run(p);
    end
    run(with_read(idle(), e, 1'b0));
    drain();
  endtask

  // Reset lands k cycles after a merge, with a read in flight. The first cycle after reset
  // allocates the same entry, and its line must not carry any byte from before the reset.
  task automatic reset_case(int k, int len);
    int e = 9;
    run(with_alloc(idle(), e, '1));
    run(with_alloc(idle(), e + 1, rand_mask(0)));
    start_rmw(e + 1);
    run(with_merge(with_fill(idle(), e + 1, 1'b0), e, rand_mask(0)));
    for (int t = 0; t < k; t++) begin
      plan_t p = idle();
      if (t == 0) p = with_read(p, e, 1'b1);
      if (t == 1) p = with_merge(p, e + 1, rand_mask(0));
      run(p);
    end
    do_reset(len);
    run(with_alloc(idle(), e, rand_mask(0)));
    run(with_merge(idle(), e, '1));
    run(with_read(idle(), e, 1'b1));
    run(with_alloc(with_read(idle(), e, 1'b0), e + 1, '1));
    run(with_read(idle(), e + 1, 1'b0));
    drain();
  endtask

  // Constrained-random traffic under the write queue's rules. Fills come a random delay after
  // their RMW read, reads and inserts wait while the buffer holds, and any cycle may carry an
  // insert, a fill and a read at once.
  task automatic random_traffic(int cycles, int merge_pct, int partial_pct, int read_pct,
                                int fwd_pct, int fill_delay, int poison_pct, int busy_entries);
    for (int t = 0; t < cycles; t++) begin
      plan_t p = idle();
      int open[$], free[$], readable[$], fillable[$], rmw_ready[$];
      for (int e = 0; e < busy_entries; e++) begin
        if (model.can_alloc(e)) free.push_back(e);
        if (model.can_merge(e)) open.push_back(e);
        if (model.fill_wait[e] && fill_due[e] >= 0 && cycle >= fill_due[e]) fillable.push_back(e);
        if (model.can_merge(e) && !model.is_full(e) && !model.fill_wait[e]) rmw_ready.push_back(e);
      end

      if (fillable.size() > 0) begin
        int e = fillable[$urandom_range(fillable.size() - 1)];
        p = with_fill(p, e, $urandom_range(99) < poison_pct);
        fill_due[e] = -1;
      end

      if (!ins_hold) begin
        bit do_merge = open.size() > 0 && ($urandom_range(99) < merge_pct || free.size() == 0);
        if (do_merge) begin
          p = with_merge(p, open[$urandom_range(open.size() - 1)], rand_mask(15));
        end else if (free.size() > 0 && $urandom_range(99) < 60) begin
          int e = free[$urandom_range(free.size() - 1)];
          if (!(p.fill_valid && p.fill_idx == e)) begin
            p = with_alloc(p, e, rand_mask(100 - partial_pct));
          end
        end
      end

      if (!rd_hold) begin
        for (int e = 0; e < busy_entries; e++) begin
          if (model.can_read(e, 1'b0)) readable.push_back(e);
        end
        if (readable.size() > 0 && $urandom_range(99) < read_pct) begin
          int e = readable[$urandom_range(readable.size() - 1)];
          bit fwd = model.poison[e] ? 1'b0 : $urandom_range(99) < fwd_pct;
          // the scheduler closes an entry to merges before its WR issues
          if (fwd || !(p.ins_valid && p.ins_merge && p.ins_idx == e) || $urandom_range(1)) begin
            p = with_read(p, e, fwd);
          end
        end
      end

      run(p);

      // the scheduler's RMW read of a partial entry
      if (rmw_ready.size() > 0 && $urandom_range(99) < 40) begin
        int e = rmw_ready[$urandom_range(rmw_ready.size() - 1)];
        if (model.can_merge(e) && !model.is_full(e) && !model.fill_wait[e]) begin
          start_rmw(e);
          fill_due[e] = cycle + $urandom_range(fill_delay);
        end
      end
    end

    // finish every fill and read back every open entry
    for (int e = 0; e < WQ_DEPTH; e++) begin
      if (model.fill_wait[e]) run(with_fill(idle(), e, 1'b0));
    end
    for (int e = 0; e < WQ_DEPTH; e++) begin
      if (model.state[e] == ENTRY_OPEN) begin
        if (!model.is_full(e)) run(with_merge(idle(), e, '1));
        run(with_read(idle(), e, 1'b0));
      end
    end
    drain();
  endtask

  initial begin
    string test;
    int    seed;
    int    cycles;
    int    merge_pct;
    int    partial_pct;
    int    read_pct;
    int    fwd_pct;
    int    fill_delay;
    int    poison_pct;
    int    busy_entries;
    int    min_hold;

    rst_n = 1'b0;
    model = new();
    cur   = idle();
    last  = idle();
    cycle = 0;
    for (int e = 0; e < WQ_DEPTH; e++) fill_due[e] = -1;
    if (!$value$plusargs("test=%s", test)) test = "random";
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    if (!$value$plusargs("cycles=%d", cycles)) cycles = 20000;
    if (!$value$plusargs("merge=%d", merge_pct)) merge_pct = 40;
    if (!$value$plusargs("partial=%d", partial_pct)) partial_pct = 40;
    if (!$value$plusargs("read=%d", read_pct)) read_pct = 40;
    if (!$value$plusargs("fwd=%d", fwd_pct)) fwd_pct = 40;
    if (!$value$plusargs("fill_delay=%d", fill_delay)) fill_delay = 12;
    if (!$value$plusargs("poison=%d", poison_pct)) poison_pct = 10;
    if (!$value$plusargs("entries=%d", busy_entries)) busy_entries = WQ_DEPTH;
    if (!$value$plusargs("min_hold=%d", min_hold)) min_hold = 0;
    void'($urandom(seed));

    do_reset(3);

    case (test)
      "merge_read": begin
        for (int others = 0; others <= 3; others++) begin
          for (int d = 0; d <= 3; d++) merge_read_case(1'b0, d, others);
          for (int d = -3; d <= 3; d++) merge_read_case(1'b1, d, others);
        end
      end
      "fill_race": begin
        for (int d = -3; d <= 3; d++) begin
          for (int gap = 1; gap <= 3; gap++) begin
            fill_race_case(d, 1'b0, gap, 1'b0);
            fill_race_case(d, 1'b0, gap, 1'b1);
            fill_race_case(d, 1'b1, gap, 1'b0);
          end
        end
      end
      "merge_burst": begin
        for (int n = 2; n <= 8; n++) begin
          for (int r = 0; r <= n; r += 2) begin
            merge_burst_case(n, 1'b0, r);
            merge_burst_case(n, 1'b1, r);
          end
        end
      end
      "forward_stream": begin
        for (int gap = 1; gap <= 4; gap++) forward_stream_case(gap);
      end
      "reset": begin
        for (int k = 0; k <= 4; k++) begin
          for (int len = 1; len <= 3; len++) reset_case(k, len);
        end
      end
      "first_cycle": begin
        for (int k = 0; k < 8; k++) begin
          do_reset(1 + k % 3);
          run(with_alloc(idle(), k, rand_mask(k % 2 ? 0 : 100)));
          if (k % 2) begin
            start_rmw(k);
            run(with_fill(idle(), k, 1'b0));
          end
          if (k % 4 < 2) begin
            run(with_read(idle(), k, 1'b1));
            run(with_merge(idle(), k, rand_mask(0)));
            run(with_read(idle(), k, 1'b0));
          end else begin
            // the entry is allocated again in the first cycle the write queue allows
            run(with_read(idle(), k, 1'b0));
            run_idle(READ_LATENCY - 1);
            run(with_alloc(idle(), k, '1));
            run(with_read(idle(), k, 1'b1));
          end
          drain();
        end
      end
      "random": begin
        random_traffic(cycles, merge_pct, partial_pct, read_pct, fwd_pct, fill_delay, poison_pct,
                       busy_entries);
      end
      default: begin
        $display("TEST FAILED: unknown test %s", test);
        $finish;
      end
    endcase

    drain();
    $display("reads checked %0d, merges %0d, fills %0d, cycles with insert hold %0d, %s %0d",
             reads_checked, merge_count, fill_count, hold_cycles, "with read hold",
             rd_hold_cycles);
    $display("races: merge and read %0d, merge then read %0d, read then merge %0d, %s %0d, %s %0d",
             race_merge_read, race_merge_then_read, race_read_merge, "merge and fill",
             race_fill_merge, "merge then fill", race_merge_fill);
    // the directed tests must have produced the races they are named for
    case (test)
      "merge_read": begin
        if (race_merge_read == 0 || race_merge_then_read == 0 || race_read_merge == 0) begin
          model.fail("race missing");
        end
      end
      "fill_race": if (race_fill_merge == 0 || race_merge_fill == 0) model.fail("race missing");
      "merge_burst": if (race_fill_merge == 0) model.fail("race missing");
      "forward_stream": if (race_merge_read == 0) model.fail("race missing");
      default: ;
    endcase
    if (model.reads.size() != 0) model.fail("reads left without data");
    if (reads_checked == 0) model.fail("no read was checked");
    if (rd_hold_cycles < min_hold) begin
      model.fail($sformatf("read hold seen in %0d cycles, at least %0d wanted", rd_hold_cycles,
                           min_hold));
    end
    if (model.errors == 0) $display("TEST PASSED");
    else $display("TEST FAILED: %0d errors", model.errors);
    $finish;
  end

  initial begin
    repeat (WATCHDOG_CYCLES) @(posedge clk);
    $display("TEST FAILED: watchdog expired");
    $finish;
  end

endmodule
