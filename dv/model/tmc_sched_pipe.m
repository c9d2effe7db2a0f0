-- Scheduler pipeline of one subchannel, one rule firing per clock cycle

const
  WQ_SIZE: 2;
  RQ_SIZE: 2;
  FWD_DEPTH: 1;
  P0_OPS: 2;              -- writes from port 0
  P1_OPS: 2;              -- reads from port 1, or one read and one write
  MAX_WRITES: 3;

type
  -- both lines sit in one bank, each in its own row
  line_t: scalarset(2);
  half_t: 0..1;
  wid_t: 0..MAX_WRITES;
  -- queue indices are plain ranges so that the pick choices need no duplicates
  wq_idx_t: 0..WQ_SIZE-1;
  rq_idx_t: 0..RQ_SIZE-1;
  data_t: array [half_t] of wid_t;
  mask_t: array [half_t] of boolean;

  wq_state_t: enum { W_FREE, W_PENDING, W_ISSUED };
  wq_entry_t: record
    st: wq_state_t;
    line: line_t;
    data: data_t;
    mask: mask_t;
    rmw: boolean;         -- RMW read in flight
  end;

  rq_state_t: enum { R_FREE, R_FILL_WAIT, R_TIED, R_DRAM, R_IN_FLIGHT, R_FWD };
  rq_entry_t: record
    st: rq_state_t;
    line: line_t;
    tie: wq_idx_t;
    accepted: wid_t;
  end;

  -- stage 1 result and stage 2 candidate of an entry
  col_kind_t: enum { C_NONE, C_RD, C_FWD, C_WR, C_RMW };
  col_cand_t: record
    kind: col_kind_t;
    rq_idx: rq_idx_t;
    wq_idx: wq_idx_t;
  end;
  row_kind_t: enum { ROW_NONE, ROW_ACT, ROW_PRE };
  row_cand_t: record
    kind: row_kind_t;
    line: line_t;         -- row of an ACT
  end;

  -- a port request with the lookup it made in the previous cycle
  port_t: record
    valid: boolean;
    write: boolean;
    line: line_t;
    full: boolean;
    hit: boolean;
    idx: wq_idx_t;
  end;

  wr_ins_t: record
    valid: boolean;
    line: line_t;
    idx: wq_idx_t;
  end;

  -- write buffer read one cycle after a WR or forward issues
  wbuf_rd_t: record
    kind: col_kind_t;
    wq_idx: wq_idx_t;
    rq_idx: rq_idx_t;
    early: boolean;       -- entry freed in its issue cycle, value holds what the read will see
    value_line: line_t;
    value: data_t;
  end;

  dram_ret_t: record
    kind: col_kind_t;
    wq_idx: wq_idx_t;
    rq_idx: rq_idx_t;
    value: data_t;
  end;

  fwd_buf_t: record
    valid: boolean;
    rq_idx: rq_idx_t;
    value: data_t;
  end;

var
  mem: array [line_t] of data_t;
  writes: array [line_t] of wid_t;
  covers: array [line_t] of array [1..MAX_WRITES] of mask_t;
  wq: array [wq_idx_t] of wq_entry_t;
  rq: array [rq_idx_t] of rq_entry_t;
  wq_ready: array [wq_idx_t] of col_kind_t;
  rq_ready: array [rq_idx_t] of col_kind_t;
  col_cand: col_cand_t;
  row_cand: row_cand_t;
  bank_open: boolean;
  bank_row: line_t;
  claimed: boolean;       -- opened by an ACT and no DRAM column command since
  wr_port: port_t;
  rd_port: port_t;
  last_wr_ins: wr_ins_t;
  wbuf_rd: wbuf_rd_t;
  dram_ret: dram_ret_t;
  fwd_buf: fwd_buf_t;
  fwd_credit: 0..FWD_DEPTH;
  writes_left: 0..P0_OPS;
  reads_left: 0..P1_OPS;
  -- the requests each port will make, chosen in the start state
  wr_script: array [1..P0_OPS] of record line: line_t; full: boolean; end;
  rd_script: array [1..P1_OPS] of record write: boolean; line: line_t; full: boolean; end;

-- allowed values

function snapshot(l: line_t; n: wid_t): data_t;
var d: data_t;
begin
  for h: half_t do
    d[h] := 0;
    for w: 1..MAX_WRITES do
      if w <= n & covers[l][w][h] then d[h] := w; end;
    end;
  end;
  return d;
end;

function allowed(l: line_t; accepted: wid_t; v: data_t): boolean;
var d: data_t;
begin
  for n: wid_t do
    if n >= accepted & n <= writes[l] then
      d := snapshot(l, n);
      if d[0] = v[0] & d[1] = v[1] then return true; end;
    end;
  end;
  return false;
end;

function is_current(l: line_t; v: data_t): boolean;
var d: data_t;
begin
  d := snapshot(l, writes[l]);
  return d[0] = v[0] & d[1] = v[1];
end;

function full_mask(m: mask_t): boolean;
begin
  return m[0] & m[1];
end;

function all_done(): boolean;
begin
  return writes_left = 0 & reads_left = 0 & !wr_port.valid & !rd_port.valid
    & dram_ret.kind = C_NONE & wbuf_rd.kind = C_NONE & !fwd_buf.valid
    & (forall e: wq_idx_t do wq[e].st = W_FREE endforall)
    & (forall r: rq_idx_t do rq[r].st = R_FREE endforall);
end;

-- stage 3 re-check of the column candidate against the live state
function col_passes(): boolean;
var r: rq_idx_t; e: wq_idx_t;
begin
  switch col_cand.kind
  case C_RD:
    r := col_cand.rq_idx;
    return rq[r].st = R_DRAM & bank_open & bank_row = rq[r].line;
  case C_FWD:
    r := col_cand.rq_idx;
    return rq[r].st = R_TIED & fwd_credit > 0;
  case C_WR:
    e := col_cand.wq_idx;
    return wq[e].st = W_PENDING & full_mask(wq[e].mask) & !wq[e].rmw
           & bank_open & bank_row = wq[e].line;
  case C_RMW:
    e := col_cand.wq_idx;
    return wq[e].st = W_PENDING & !full_mask(wq[e].mask) & !wq[e].rmw
           & bank_open & bank_row = wq[e].line;
  else
    return false;
  endswitch;
end;

-- one bank, so a row command never shares a cycle with a DRAM column command; a row that was
-- opened for a request is not closed before a column command has reached it
function row_passes(col_issues: boolean): boolean;
begin
  if col_issues & col_cand.kind != C_FWD then return false; end;
  return (row_cand.kind = ROW_ACT & !bank_open) | (row_cand.kind = ROW_PRE & bank_open & !claimed);
end;

function needs_row(l: line_t): boolean;
begin
  return (exists i: wq_idx_t do wq[i].st = W_PENDING & wq[i].line = l endexists)
       | (exists i: rq_idx_t do rq[i].st = R_DRAM & rq[i].line = l endexists);
end;

-- stage 2 choices: an entry with a stage 1 result that is not the one stage 3 decides now
function rq_pickable(r: rq_idx_t): boolean;
begin
  return rq_ready[r] != C_NONE & rq[r].st != R_FREE
         & !((col_cand.kind = C_RD | col_cand.kind = C_FWD) & col_cand.rq_idx = r);
end;

function wq_pickable(e: wq_idx_t): boolean;
begin
  return wq_ready[e] != C_NONE & wq[e].st = W_PENDING
         & !((col_cand.kind = C_WR | col_cand.kind = C_RMW) & col_cand.wq_idx = e);
end;

procedure clear_col(var c: col_cand_t);
begin
  undefine c;
  c.kind := C_NONE;
end;

-- port 1 makes at most one write, a full one, so that three writes at most meet on a line
ruleset w1: line_t; f1: boolean; w2: line_t; f2: boolean; r1: line_t; k1: boolean; r2: line_t do
startstate
begin
  wr_script[1].line := w1;
  wr_script[1].full := f1;
  wr_script[2].line := w2;
  wr_script[2].full := f2;
  rd_script[1].write := k1;
  rd_script[1].line := r1;
  rd_script[1].full := true;
  rd_script[2].write := false;
  rd_script[2].line := r2;
  rd_script[2].full := true;
  for l: line_t do
    mem[l][0] := 0;
    mem[l][1] := 0;
    writes[l] := 0;
  end;
  undefine covers;
  for e: wq_idx_t do
    undefine wq[e];
    wq[e].st := W_FREE;
    wq_ready[e] := C_NONE;
  end;
  for r: rq_idx_t do
    undefine rq[r];
    rq[r].st := R_FREE;
    rq_ready[r] := C_NONE;
  end;
  clear_col(col_cand);
  undefine row_cand;
  row_cand.kind := ROW_NONE;
  bank_open := false;
  undefine bank_row;
  claimed := false;
  undefine wr_port;
  wr_port.valid := false;
  undefine rd_port;
  rd_port.valid := false;
  undefine last_wr_ins;
  last_wr_ins.valid := false;
  undefine wbuf_rd;
  wbuf_rd.kind := C_NONE;
  undefine dram_ret;
  dram_ret.kind := C_NONE;
  undefine fwd_buf;
  fwd_buf.valid := false;
  fwd_credit := FWD_DEPTH;
  writes_left := P0_OPS;
  reads_left := P1_OPS;
end;
end;

-- Choices of one cycle: whether port 0 takes its next write and port 1 its next read, the stage
-- 2 column and row picks, and whether an issuing WR frees its entry at the end of its issue cycle,
-- one cycle earlier than the plan allows.
ruleset
  wr_new: boolean; rd_new: boolean;
  col_pick: 0..2; pick_rq: rq_idx_t; pick_wq: wq_idx_t;
  row_pick: row_kind_t; act_line: line_t;
  free_now: boolean
do
rule "cycle"
  -- ignore choices that name something unused, so every cycle has one representative
  (!wr_new | (!wr_port.valid & writes_left > 0))
  & (!rd_new | (!rd_port.valid & reads_left > 0))
  & (col_pick = 1 | pick_rq = 0) & (col_pick = 2 | pick_wq = 0)
  & (col_pick != 1 | rq_pickable(pick_rq))
  & (col_pick != 2 | wq_pickable(pick_wq))
  & (row_pick = ROW_ACT | act_line = wr_script[1].line)
  & (row_pick != ROW_ACT | (!bank_open & needs_row(act_line)))
  & (row_pick != ROW_PRE | (bank_open & exists l: line_t do l != bank_row & needs_row(l) endexists))
  & (!free_now | (col_passes() & col_cand.kind = C_WR))
==>
var
  owq: array [wq_idx_t] of wq_entry_t;
  old_writes: array [line_t] of wid_t;
  orq: array [rq_idx_t] of rq_entry_t;
  issue_col: col_cand_t;
  early_free: boolean;
  issue_row: row_kind_t;
  ret_busy: boolean;
  fill: boolean;
  fill_idx: wq_idx_t;
  fill_value: data_t;
  merge: boolean;
  merge_idx: wq_idx_t;
  alloc: boolean;
  alloc_idx: wq_idx_t;
  wr_done: boolean;
  wp: port_t;
  wr_id: wid_t;
  rd_done: boolean;
  r_new: rq_idx_t;
  e: wq_idx_t;
  r: rq_idx_t;
  l: line_t;
  v: data_t;
  found: boolean;
  new_wbuf_rd: wbuf_rd_t;
  new_ret: dram_ret_t;
begin
  owq := wq;
  orq := rq;
  old_writes := writes;
  undefine new_wbuf_rd;
  new_wbuf_rd.kind := C_NONE;
  undefine new_ret;
  new_ret.kind := C_NONE;

  -- stage 3: re-check the candidates against the live state
  issue_col := col_cand;
  if !col_passes() then clear_col(issue_col); end;
  early_free := free_now;
  if issue_col.kind = C_FWD then
    r := issue_col.rq_idx;
    e := orq[r].tie;
    if !(owq[e].st = W_PENDING & owq[e].line = orq[r].line & full_mask(owq[e].mask)) then
      error "live tie points at an entry that does not hold the line";
    end;
    issue_col.wq_idx := e;
  end;
  issue_row := row_cand.kind;
  if !row_passes(issue_col.kind != C_NONE) then issue_row := ROW_NONE; end;

  -- DRAM return of the read issued last cycle
  ret_busy := dram_ret.kind != C_NONE;
  fill := false;
  switch dram_ret.kind
  case C_RD:
    r := dram_ret.rq_idx;
    if orq[r].st != R_IN_FLIGHT then error "DRAM return for a read that is not in flight"; end;
    assert allowed(orq[r].line, orq[r].accepted, dram_ret.value)
      "read returned a value the ordering rules forbid";
    undefine rq[r];
    rq[r].st := R_FREE;
  case C_RMW:
    fill := true;
    fill_idx := dram_ret.wq_idx;
    fill_value := dram_ret.value;
    if !(owq[fill_idx].st = W_PENDING & owq[fill_idx].rmw) then
      error "RMW fill for an entry that is not waiting";
    end;
  else
  endswitch;

  -- forward buffer drains in a cycle with no DRAM return
  if !ret_busy & fwd_buf.valid then
    r := fwd_buf.rq_idx;
    if orq[r].st != R_FWD then error "forwarded line for a read that is not waiting"; end;
    assert allowed(orq[r].line, orq[r].accepted, fwd_buf.value)
      "forwarded read returned a value the ordering rules forbid";
    undefine rq[r];
    rq[r].st := R_FREE;
    undefine fwd_buf;
    fwd_buf.valid := false;
    fwd_credit := fwd_credit + 1;
  end;

  -- write buffer read of the WR or forward issued last cycle
  switch wbuf_rd.kind
  case C_WR:
    e := wbuf_rd.wq_idx;
    if wbuf_rd.early then
      mem[wbuf_rd.value_line] := wbuf_rd.value;
    else
      mem[owq[e].line] := owq[e].data;
    end;
  case C_FWD:
    e := wbuf_rd.wq_idx;
    if fwd_buf.valid then error "forward buffer overflow"; end;
    fwd_buf.valid := true;
    fwd_buf.rq_idx := wbuf_rd.rq_idx;
    fwd_buf.value := owq[e].data;
  else
  endswitch;

  -- entries issued last cycle are free from the next cycle on
  for i: wq_idx_t do
    if owq[i].st = W_ISSUED then
      undefine wq[i];
      wq[i].st := W_FREE;
    end;
  end;

  -- stage 3 effects
  switch issue_col.kind
  case C_RD:
    r := issue_col.rq_idx;
    rq[r].st := R_IN_FLIGHT;
    new_ret.kind := C_RD;
    new_ret.rq_idx := r;
    new_ret.value := mem[orq[r].line];
  case C_FWD:
    r := issue_col.rq_idx;
    rq[r].st := R_FWD;
    fwd_credit := fwd_credit - 1;
    new_wbuf_rd.kind := C_FWD;
    new_wbuf_rd.rq_idx := r;
    new_wbuf_rd.wq_idx := issue_col.wq_idx;
    new_wbuf_rd.early := false;
  case C_WR:
    e := issue_col.wq_idx;
    wq[e].st := W_ISSUED;
    new_wbuf_rd.kind := C_WR;
    new_wbuf_rd.wq_idx := e;
    new_wbuf_rd.early := early_free;
    -- the tie is cleared and the read goes to DRAM behind this WR
    for i: rq_idx_t do
      if orq[i].st = R_TIED & orq[i].tie = e then rq[i].st := R_DRAM; end;
      if orq[i].st = R_FILL_WAIT & orq[i].tie = e then error "WR issued under a waiting read"; end;
    end;
  case C_RMW:
    e := issue_col.wq_idx;
    wq[e].rmw := true;
    new_ret.kind := C_RMW;
    new_ret.wq_idx := e;
    new_ret.value := mem[owq[e].line];
  else
  endswitch;
  if issue_col.kind = C_RD | issue_col.kind = C_WR | issue_col.kind = C_RMW then
    claimed := false;
  end;
  switch issue_row
  case ROW_ACT:
    bank_open := true;
    bank_row := row_cand.line;
    claimed := true;
  case ROW_PRE:
    bank_open := false;
    undefine bank_row;
    claimed := false;
  else
  endswitch;

  -- insert stage, write: validate the lookup, then merge, allocate or wait
  -- one write insert per cycle, port 0 first
  wr_done := false;
  merge := false;
  alloc := false;
  undefine wp;
  wp.valid := false;
  if wr_port.valid then
    wp := wr_port;
  elsif rd_port.valid & rd_port.write then
    wp := rd_port;
  end;
  if wp.valid then
    l := wp.line;
    found := false;
    if wp.hit then
      e := wp.idx;
      found := owq[e].st = W_PENDING & owq[e].line = l;
    end;
    if !found & last_wr_ins.valid & last_wr_ins.line = l then
      e := last_wr_ins.idx;
      found := true;
    end;
    if found then
      -- closed while picked by stage 2 and undecided, which includes the cycle it issues
      if !((col_cand.kind = C_WR | col_cand.kind = C_RMW) & col_cand.wq_idx = e) then
        merge := true;
        merge_idx := e;
        wr_done := true;
      end;
    else
      for i: wq_idx_t do
        if owq[i].st = W_FREE then alloc_idx := i; alloc := true; end;
      end;
      wr_done := alloc;
    end;
  end;
  if wr_done then
    l := wp.line;
    wr_id := writes[l] + 1;
    writes[l] := wr_id;
    covers[l][wr_id][0] := true;
    covers[l][wr_id][1] := wp.full;
    if merge then
      if wq[merge_idx].st != W_PENDING | wq[merge_idx].line != l then error "merge into a closed entry"; end;
      wq[merge_idx].data[0] := wr_id;
      wq[merge_idx].mask[0] := true;
      if wp.full then
        wq[merge_idx].data[1] := wr_id;
        wq[merge_idx].mask[1] := true;
      end;
    else
      e := alloc_idx;
      wq[e].st := W_PENDING;
      wq[e].line := l;
      wq[e].rmw := false;
      wq[e].data[0] := wr_id;
      wq[e].mask[0] := true;
      wq[e].mask[1] := wp.full;
      if wp.full then wq[e].data[1] := wr_id; end;
    end;
  end;

  -- RMW fill writes only the halves still unwritten, after this cycle's merge
  if fill then
    for h: half_t do
      if !wq[fill_idx].mask[h] then
        wq[fill_idx].data[h] := fill_value[h];
        wq[fill_idx].mask[h] := true;
      end;
    end;
    wq[fill_idx].rmw := false;
  end;

  -- insert stage, read: a valid hit ties, a miss is re-checked against two cycles of inserts
  rd_done := false;
  if rd_port.valid & !rd_port.write & exists i: rq_idx_t do orq[i].st = R_FREE endexists then
    l := rd_port.line;
    for i: rq_idx_t do
      if orq[i].st = R_FREE then r_new := i; end;
    end;
    rd_done := true;
    found := false;
    if rd_port.hit then
      e := rd_port.idx;
      found := owq[e].st = W_PENDING & owq[e].line = l;
    end;
    if !found & last_wr_ins.valid & last_wr_ins.line = l then
      e := last_wr_ins.idx;
      found := true;
    end;
    if !found & alloc & wp.line = l then
      e := alloc_idx;
      found := true;
    end;
    if found & issue_col.kind = C_WR & issue_col.wq_idx = e then found := false; end;
    rq[r_new].line := l;
    rq[r_new].accepted := old_writes[l];
    if found then
      rq[r_new].tie := e;
      -- the mask seen here is the registered one, so a fill or merge of this cycle counts next cycle
      if alloc & alloc_idx = e then
        rq[r_new].st := wp.full ? R_TIED : R_FILL_WAIT;
      elsif full_mask(owq[e].mask) then
        rq[r_new].st := R_TIED;
      else
        rq[r_new].st := R_FILL_WAIT;
      end;
    else
      rq[r_new].st := R_DRAM;
    end;
  end;

  -- reads waiting for a partial entry see its registered full mask
  for i: rq_idx_t do
    if orq[i].st = R_FILL_WAIT then
      e := orq[i].tie;
      if owq[e].st = W_PENDING & full_mask(owq[e].mask) then rq[i].st := R_TIED; end;
    end;
  end;

  -- write buffer read and DRAM return pipes
  wbuf_rd := new_wbuf_rd;
  dram_ret := new_ret;

  -- the array is read next cycle, and nothing can write the entry before then
  if early_free then
    e := issue_col.wq_idx;
    wbuf_rd.value_line := wq[e].line;
    wbuf_rd.value := wq[e].data;
    undefine wq[e];
    wq[e].st := W_FREE;
  end;

  -- stage 2 picks among stage 1 results
  clear_col(col_cand);
  if col_pick = 1 then
    col_cand.kind := rq_ready[pick_rq];
    col_cand.rq_idx := pick_rq;
  end;
  if col_pick = 2 then
    col_cand.kind := wq_ready[pick_wq];
    col_cand.wq_idx := pick_wq;
  end;
  undefine row_cand;
  row_cand.kind := row_pick;
  if row_pick = ROW_ACT then row_cand.line := act_line; end;

  -- stage 1 from the state at the start of the cycle, with live row state
  for i: rq_idx_t do
    rq_ready[i] := C_NONE;
    if orq[i].st = R_DRAM & bank_open & bank_row = orq[i].line then rq_ready[i] := C_RD; end;
    if orq[i].st = R_TIED then rq_ready[i] := C_FWD; end;
  end;
  for i: wq_idx_t do
    wq_ready[i] := C_NONE;
    if owq[i].st = W_PENDING & !owq[i].rmw & bank_open & bank_row = owq[i].line then
      if full_mask(owq[i].mask) then wq_ready[i] := C_WR; else wq_ready[i] := C_RMW; end;
    end;
  end;


  -- last cycle's write allocation, for the insert-stage re-check
  undefine last_wr_ins;
  last_wr_ins.valid := alloc;
  if alloc then
    last_wr_ins.line := wp.line;
    last_wr_ins.idx := alloc_idx;
  end;

  -- ports: a request that stays offered redoes its lookup against this cycle's table
  if wr_done & wr_port.valid then
    undefine wr_port;
    wr_port.valid := false;
  elsif wr_done then
    rd_done := true;
  end;
  if rd_done then
    undefine rd_port;
    rd_port.valid := false;
  end;
  if wr_new then
    wr_port.valid := true;
    wr_port.write := true;
    wr_port.line := wr_script[P0_OPS + 1 - writes_left].line;
    wr_port.full := wr_script[P0_OPS + 1 - writes_left].full;
    writes_left := writes_left - 1;
  end;
  if rd_new then
    rd_port.valid := true;
    rd_port.write := rd_script[P1_OPS + 1 - reads_left].write;
    rd_port.line := rd_script[P1_OPS + 1 - reads_left].line;
    rd_port.full := rd_script[P1_OPS + 1 - reads_left].full;
    reads_left := reads_left - 1;
  end;
  if wr_port.valid then
    wr_port.hit := false;
    undefine wr_port.idx;
    for i: wq_idx_t do
      if owq[i].st = W_PENDING & owq[i].line = wr_port.line then
        wr_port.hit := true;
        wr_port.idx := i;
      end;
    end;
  end;
  if rd_port.valid then
    rd_port.hit := false;
    undefine rd_port.idx;
    for i: wq_idx_t do
      if owq[i].st = W_PENDING & owq[i].line = rd_port.line then
        rd_port.hit := true;
        rd_port.idx := i;
      end;
    end;
  end;
end;
end;

-- invariants

invariant "at most one unissued write per line"
  forall a: wq_idx_t do forall b: wq_idx_t do
    (a != b & wq[a].st = W_PENDING & wq[b].st = W_PENDING) -> wq[a].line != wq[b].line
  endforall endforall;

invariant "a tied read points at a pending entry of its line"
  forall r: rq_idx_t do
    (rq[r].st = R_TIED | rq[r].st = R_FILL_WAIT)
      -> (wq[rq[r].tie].st = W_PENDING & wq[rq[r].tie].line = rq[r].line)
  endforall;

invariant "a full pending entry holds the line as it stands"
  forall e: wq_idx_t do
    (wq[e].st = W_PENDING & full_mask(wq[e].mask) & !wq[e].rmw) -> is_current(wq[e].line, wq[e].data)
  endforall;

liveness "every request completes"
  all_done();

-- situations the model must reach

cover "second review case 1: offered read carries a hit on an entry that has issued"
  rd_port.valid & !rd_port.write & rd_port.hit & wq[rd_port.idx].st != W_PENDING;

-- the write allocates the highest free index, here the one the read's stale hit names
cover "second review case 1: offered read carries a hit on a freed entry that a write reuses now"
  rd_port.valid & !rd_port.write & rd_port.hit & wq[rd_port.idx].st = W_FREE
  & wr_port.valid & !wr_port.hit & wr_port.line != rd_port.line
  & (forall e: wq_idx_t do wq[e].st = W_FREE -> e <= rd_port.idx endforall)
  & !(exists e: wq_idx_t do wq[e].st = W_PENDING & wq[e].line = wr_port.line endexists);

cover "finding 1: forward candidate whose tie was cleared by the WR"
  col_cand.kind = C_FWD & rq[col_cand.rq_idx].st = R_DRAM;

cover "finding 5: write to a line whose entry is picked waits at insert"
  wr_port.valid & (col_cand.kind = C_WR | col_cand.kind = C_RMW)
  & wq[col_cand.wq_idx].st = W_PENDING & wq[col_cand.wq_idx].line = wr_port.line;

cover "read miss re-checked against the previous cycle's write insert"
  rd_port.valid & !rd_port.write & !rd_port.hit & last_wr_ins.valid & last_wr_ins.line = rd_port.line;

cover "forward held back by the forward buffer credit"
  fwd_credit = 0 & exists r: rq_idx_t do rq[r].st = R_TIED endexists;

cover "merge in the cycle of the RMW fill"
  dram_ret.kind = C_RMW & wr_port.valid & wr_port.line = wq[dram_ret.wq_idx].line;

cover "PRE candidate held back by the claim of a row opened for another request"
  row_cand.kind = ROW_PRE & bank_open & claimed;

cover "write from port 1 re-checked against port 0's write of the previous cycle"
  rd_port.valid & rd_port.write & !rd_port.hit & last_wr_ins.valid & last_wr_ins.line = rd_port.line;
