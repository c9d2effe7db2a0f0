// Transaction-level reference model: memory image with the values each byte may return, the
// expected response of every line, and the throughput bound of a traffic pattern
class tmc_tb_ref_model;
  tmc_tb_config       cfg;
  tmc_tb_write_record history[longint]                [$];
  line_data_t         base[longint];
  bit                 unknown[longint];
  bit                 uncorrectable[longint];
  longint             open_reads[longint];
  longint             fence_time             [NUM_SC];
  longint             fence_certain          [NUM_SC];
  longint             dram_lost_at           [NUM_SC];
  longint             defined_from[longint];

  function new(tmc_tb_config cfg);
    this.cfg = cfg;
    foreach (fence_time[sc]) begin
      fence_time[sc]    = NEVER;
      fence_certain[sc] = NEVER;
      dram_lost_at[sc]  = LONG_AGO;
    end
  endfunction

  // writes
  function void add_write(longint uid, int port, longint line, longint t_start, line_data_t data,
                          line_mask_t mask);
    tmc_tb_write_record record = new(uid, port, t_start, data, mask);
    history[line].push_back(record);
  endfunction

  function void complete_write(longint uid, longint line, longint t_done);
    foreach (history[line][i]) if (history[line][i].uid == uid) history[line][i].t_done = t_done;
    if (mask_full_write(uid, line)) begin
      if (uncorrectable.exists(line)) uncorrectable.delete(line);
      if (unknown.exists(line) && accepted_after_loss(uid, line)) begin
        unknown.delete(line);
        defined_from[line] = t_done;
      end
    end
    prune(line, t_done);
  endfunction

  function bit mask_full_write(longint uid, longint line);
    foreach (history[line][i]) if (history[line][i].uid == uid) return &history[line][i].mask;
    return 0;
  endfunction

  // reads
  function void read_opened(longint uid, longint t_ar);
    open_reads[uid] = t_ar;
  endfunction

  function void read_closed(longint uid);
    if (open_reads.exists(uid)) open_reads.delete(uid);
  endfunction

  function longint oldest_open_read(longint now);
    longint oldest = now;
    foreach (open_reads[uid]) if (open_reads[uid] < oldest) oldest = open_reads[uid];
    return oldest;
  endfunction

  // Record b supersedes record a on a byte when both write it, b completed before the read
  // was issued, and b is ordered after a: its AW came after a's B, or both came from one port
  // and b's AW came later.
  function bit supersedes(tmc_tb_write_record b, tmc_tb_write_record a, int index, longint t_ar);
    if (b == a || !b.mask[index] || b.t_done >= t_ar) return 0;
    return b.t_start > a.t_done || (b.port == a.port && b.t_start > a.t_start);
  endfunction

  function void allowed(longint line, int index, longint t_ar, longint now,
                        ref byte unsigned values[$]);
    longint sources[$];
    allowed_sources(line, index, t_ar, now, values, sources);
  endfunction

  // Allowed values of one byte with the record that gives each (-1 for the initial value).
  function void allowed_sources(longint line, int index, longint t_ar, longint now,
                                ref byte unsigned values[$], ref longint sources[$]);
    bit base_allowed = 1;
    values.delete();
    sources.delete();
    if (history.exists(line)) begin
      foreach (history[line][i]) begin
        tmc_tb_write_record record = history[line][i];
        if (record.mask[index] && record.t_done < t_ar) base_allowed = 0;
      end
      foreach (history[line][i]) begin
        tmc_tb_write_record record = history[line][i];
        bit                 superseded = 0;
        if (!record.mask[index]) continue;
        if (record.t_done < t_ar) begin
          foreach (history[line][j])
          if (supersedes(history[line][j], record, index, t_ar)) superseded = 1;
          if (superseded) continue;
        end else if (record.t_start > now) continue;
        values.push_back(record.data[8*index+:8]);
        sources.push_back(record.uid);
      end
    end
    if (base_allowed) begin
      values.push_back(base.exists(line) ? base[line][8*index+:8] : 8'h00);
      sources.push_back(-1);
    end
  endfunction

  // b must come after a in every order the ordering rules allow
  static function bit ordered_after(tmc_tb_write_record b, tmc_tb_write_record a);
    return b.t_start > a.t_done || (b.port == a.port && b.t_start > a.t_start);
  endfunction

  // A read sees each write whole or not at all. Once a byte shows a value that only record w
  // can give, every other byte w wrote must show w or a record that may follow w. Returns the
  // reason when the returned bytes (seen) break that.
  function string torn(longint line, longint t_ar, longint now, line_data_t data,
                       line_mask_t seen);
    dram_loc_t loc = cfg.decode(line);
    if (!history.exists(line)) return "";

    // A DRAM reset since the AR replaced the records that the read may have seen.
    if (dram_lost_at[loc.sc] > t_ar) return "";
    foreach (history[line][w]) begin
      tmc_tb_write_record record = history[line][w];
      int                 witness = -1;
      if (record.t_start > now) continue;
      for (int i = 0; i < LINE_BYTES && witness < 0; i++) begin
        byte unsigned values [$];
        longint       sources[$];
        int           givers = 0;
        bit           mine = 0;
        if (!seen[i] || !record.mask[i] || data[8*i+:8] != record.data[8*i+:8]) continue;
        allowed_sources(line, i, t_ar, now, values, sources);
        foreach (values[k])
        if (values[k] == data[8*i+:8]) begin
          givers++;
          if (sources[k] == record.uid) mine = 1;
        end
        if (mine && givers == 1) witness = i;
      end
      if (witness < 0) continue;
      for (int i = 0; i < LINE_BYTES; i++) begin
        byte unsigned values [$];
        longint       sources[$];
        bit           explained = 0;
        if (!seen[i] || !record.mask[i] || data[8*i+:8] == record.data[8*i+:8]) continue;
        allowed_sources(line, i, t_ar, now, values, sources);
        foreach (values[k])
        if (values[k] == data[8*i+:8] && sources[k] >= 0)
          foreach (history[line][v])
          if (history[line][v].uid == sources[k] && !ordered_after(record, history[line][v]))
            explained = 1;
        if (!explained)
          return $sformatf(
            "line %0h torn: byte %0d shows write uid %0d but byte %0d holds %02h, which no write that may follow it gave",
            line,
            witness,
            record.uid,
            i,
            data[8*i+:8]
          );
      end
    end
    return "";
  endfunction

  // A record that every later read must see past, on every byte it wrote, is dropped.
  function void prune(longint line, longint now);
    longint horizon = oldest_open_read(now + 1);
    if (history[line].size() < 12) return;
    for (int i = history[line].size() - 1; i >= 0; i--) begin
      tmc_tb_write_record record = history[line][i];
      bit                 removable = record.t_done != NEVER;
      for (int index = 0; index < LINE_BYTES && removable; index++) begin
        bit covered = !record.mask[index];
        foreach (history[line][j])
        if (supersedes(history[line][j], record, index, horizon)) covered = 1;
        if (!covered) removable = 0;
      end
      if (removable) history[line].delete(i);
    end
  endfunction

  // A DRAM reset of the subchannel in cycle t leaves the content of every line undefined. A
  // write accepted before t may have reached the DRAM before the reset, so only a full write
  // accepted later defines the line again. A write still without its B may be applied on
  // either side of the reset, so its record stays.
  function void dram_reset(int sc, longint t);
    longint lines[$];
    dram_lost_at[sc] = t;
    foreach (history[line]) lines.push_back(line);
    foreach (base[line]) lines.push_back(line);
    foreach (uncorrectable[line]) lines.push_back(line);
    foreach (lines[i]) begin
      dram_loc_t loc = cfg.decode(lines[i]);
      if (loc.sc != sc) continue;
      if (history.exists(lines[i]))
        for (int k = history[lines[i]].size() - 1; k >= 0; k--)
        if (history[lines[i]][k].t_done != NEVER) history[lines[i]].delete(k);
      uncorrectable.delete(lines[i]);
      base[lines[i]]    = '0;
      unknown[lines[i]] = 1;
      defined_from.delete(lines[i]);
    end
  endfunction

  function bit accepted_after_loss(longint uid, longint line);
    dram_loc_t loc = cfg.decode(line);
    longint    lost = dram_lost_at[loc.sc];
    foreach (history[line][i]) if (history[line][i].uid == uid) return history[line][i].t_start > lost;
    return 0;
  endfunction

  // After a reset the queues are gone and the DRAM content is the memory image.
  function void reseed(longint line, line_data_t data, bit valid);
    history.delete(line);
    base[line] = data;
    if (!valid) unknown[line] = 1;
  endfunction

  function void set_fence(int sc, longint t_timeout);
    if (t_timeout < fence_time[sc]) begin
      fence_time[sc]    = t_timeout;
      fence_certain[sc] = t_timeout + 4;
    end
  endfunction

  // Response that a read line must carry: 0 OKAY with data checked, 1 SLVERR, 2 either with
  // data unchecked, 3 OKAY or SLVERR with data checked when OKAY
  function int line_rule(longint line, int sc, longint t_ar);
    if (t_ar > fence_certain[sc]) return 1;
    if (uncorrectable.exists(line)) return 1;
    if (unknown.exists(line)) return 2;
    if (defined_from.exists(line) && t_ar <= defined_from[line]) return 2;
    if (fence_time[sc] != NEVER) return 3;
    return 0;
  endfunction

  // Data-bus time a pattern needs at least, per subchannel, in CK. See the Verification
  // document for the rule.
  function real bound_time(tb_pattern_t pattern);
    longint lines = pattern.reads + pattern.writes;
    real    groups = pattern.bank_groups > 0 ? pattern.bank_groups : 1;
    real    ranks = pattern.ranks > 0 ? pattern.ranks : 1;
    real    bus;
    real    group;
    real    act;
    real    turnaround = 0;
    real    result;
    int     per_batch;
    bus = lines * (cfg.tim.t_ccd_s > 8 ? cfg.tim.t_ccd_s : 8);
    group = (pattern.reads * real'(cfg.tim.t_ccd_l) + pattern.writes * real'(cfg.tim.t_ccd_l_wr)) / groups;
    act = pattern.activates / ranks *
      (cfg.tim.t_rrd_s > cfg.tim.t_faw / 4.0 ? real'(cfg.tim.t_rrd_s) : cfg.tim.t_faw / 4.0);
    per_batch = cfg.wq_hwm - cfg.wq_lwm;
    if (cfg.max_batch > 0 && cfg.max_batch < per_batch) per_batch = cfg.max_batch;
    if (per_batch < 1) per_batch = 1;
    if (pattern.writes > 0 && pattern.reads > 0)
      turnaround = ((pattern.writes + per_batch - 1) / per_batch) *
        real'((cfg.tim.t_rtw - 8) + (cfg.tim.cwl + cfg.tim.t_wtr_s));
    result = bus;
    if (group > result) result = group;
    if (act > result) result = act;
    result += turnaround;

    // One rank has no data-bus use during tRFC of every tREFI.
    if (cfg.maintenance && cfg.ref_cfg.enable && !cfg.ref_cfg.same_bank && ranks == 1)
      result = result / (1.0 - real'(cfg.tim.t_rfc) / cfg.tim.t_refi);
    return result;
  endfunction

  function real bound_utilization(tb_pattern_t pattern);
    real needed = bound_time(pattern);
    if (needed <= 0) return 1.0;
    return 8.0 * (pattern.reads + pattern.writes) / needed;
  endfunction
endclass
