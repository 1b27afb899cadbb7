// Synchronous models and checks of tb_rhm_quar

// Host requests
task automatic host_generate();
  req_t req;
  row_addr_t row;
  if (!host_enable || host_queue.size() > 1 || host_outstanding >= max_host_outstanding) return;
  if (!chance(p_host)) return;
  if (hot_rows.size() != 0 && chance(p_hot)) begin
    row = hot_rows[$urandom_range(hot_rows.size()-1)];
    req.col = col_t'($urandom_range(3));
  end else begin
    row.rank = rank_t'($urandom_range(NUM_RANKS - 1));
    row.bg   = bg_t'($urandom_range(BANK_GROUPS - 1));
    row.ba   = ba_t'($urandom_range(BANKS_PER_GROUP - 1));
    row.row  = row_t'($urandom_range(int'(cfg.quar_base) - 1));
    if (chance(p_reserved)) begin
      row.row = chance(50) ? row_t'(cfg.quar_base + $urandom_range(SLOT_ROWS - 1)) :
          row_t'(cfg.table_base + $urandom_range(TABLE_ROWS - 1));
    end
    req.col = col_t'($urandom_range(LINES_PER_ROW - 1));
  end
  req.rank = row.rank;
  req.bg = row.bg;
  req.ba = row.ba;
  req.row = row.row;
  req.write = chance(p_write);
  req.tag = '0;
  host_queue.push_back(req);
endtask

task automatic host_drive();
  if (host_valid && host_ready) begin
    host_rec_t rec;
    row_addr_t row;
    int key;
    row = make_row(bank_of(host_req.rank, host_req.bg, host_req.ba), host_req.row);
    key = row_key(row);
    if (!open) fail("request accepted while open_o is low");
    rec.row = row;
    rec.col = host_req.col;
    rec.write = host_req.write;
    rec.seq = row_next_seq.exists(key) ? row_next_seq[key] : 0;
    row_next_seq[key] = rec.seq + 1;
    rec.accepted = cycle;
    rec.reserved = reserved_row(row.row);
    rec.seen = 1'b0;
    rec.first_valid = 0;
    host_recs[host_req.tag] = rec;
    host_outstanding++;
    host_accepted++;
    void'(host_queue.pop_front());
    host_valid <= 1'b0;
  end
  if ((!host_valid || host_ready) && host_queue.size() != 0) begin
    int unsigned tag;
    bit found;
    found = 1'b0;
    tag   = $urandom_range(HOST_TAGS - 1);
    for (int unsigned step = 0; step < HOST_TAGS && !found; step++) begin
      if (!tag_busy[(tag+step)%HOST_TAGS]) begin
        tag   = (tag + step) % HOST_TAGS;
        found = 1'b1;
      end
    end
    if (found && !(host_valid && !host_ready)) begin
      req_t req;
      req = host_queue[0];
      req.tag = REQ_TAG_W'(tag);
      tag_busy[tag] = 1'b1;
      host_queue[0] = req;
      host_req   <= req;
      host_valid <= 1'b1;
    end
  end
endtask

// Every request leaves once, in row order, where its data lives
task automatic check_output();
  host_rec_t rec;
  row_addr_t place;
  int key;
  if (out_valid && host_recs.exists(out_req.tag) && !host_recs[out_req.tag].seen) begin
    host_recs[out_req.tag].seen = 1'b1;
    host_recs[out_req.tag].first_valid = cycle;
  end
  if (!(out_valid && out_ready)) return;
  if (!host_recs.exists(out_req.tag)) begin
    fail($sformatf("request with tag %0d left but none is outstanding", out_req.tag));
    return;
  end
  rec = host_recs[out_req.tag];
  host_recs.delete(out_req.tag);
  tag_busy[out_req.tag] = 1'b0;
  host_outstanding--;
  host_left++;
  key   = row_key(rec.row);
  place = make_row(bank_of(out_req.rank, out_req.bg, out_req.ba), out_req.row);
  row_left[key] = row_left.exists(key) ? row_left[key] + 1 : 1;

  // Order per row
  if (row_out_seq.exists(key) && rec.seq < row_out_seq[key]) begin
    fail($sformatf(
         "row %h: request %0d left after request %0d", rec.row, rec.seq, row_out_seq[key] - 1));
  end
  row_out_seq[key] = rec.seq + 1;

  if (out_req.col != rec.col || out_req.write != rec.write) begin
    fail($sformatf("tag %0d: column or direction changed", out_req.tag));
  end

  // Latency with nothing in either filter
  if (check_neg_latency && filters_empty && rec.first_valid != rec.accepted + 1) begin
    fail($sformatf(
         "row %h with empty filters: accepted %0d, valid first at %0d",
         rec.row,
         rec.accepted,
         rec.first_valid
         ));
  end

  if (rec.reserved) begin
    if (!out_req.error || place != rec.row) begin
      fail($sformatf("reserved row %h left as %h with error %0d", rec.row, place, out_req.error));
    end
    return;
  end
  if (out_req.error) begin
    if (!error_rows.exists(key)) fail($sformatf("row %h left with error set", rec.row));
    return;
  end
  if (error_rows.exists(key)) error_rows[key]++;

  // Location: the model's until the release; nothing of a held row after hold_empty_o
  if (mv_active && rec.row == mv_row && mv_hold_empty && !mv_released) begin
    fail($sformatf("row %h left during its move after hold_empty_o", rec.row));
  end
  if (place != location_of(rec.row)) begin
    fail($sformatf("row %h left for %h, its data is at %h", rec.row, place, location_of(rec.row)));
  end
  fe_xfers.push_back('{req: out_req, home: rec.row});
endtask

// Front end of the request path: transfers performed in order, some held back
task automatic perform_xfer(int index);
  xfer_t xfer;
  int key;
  row_addr_t place;
  xfer = fe_xfers[index];
  fe_xfers.delete(index);
  place = make_row(bank_of(xfer.req.rank, xfer.req.bg, xfer.req.ba), xfer.req.row);
  key   = line_key(line_of(place, xfer.req.col));
  if (xfer.req.write) begin
    logic [LINE_BITS-1:0] value;
    write_serial++;
    value = {LINE_BITS / 64{64'hd000_0000_0000_0000 | 64'(write_serial)}};
    mem[key] = value;
    line_poison[key] = 1'b0;
    shadow[shadow_key(xfer.home, xfer.req.col)] = value;
  end else begin
    host_reads_checked++;
    if (read_line(key) != expected_data(xfer.home, xfer.req.col)) begin
      fail($sformatf(
           "read of row %h col %0d at %h: data %h, expected %h",
           xfer.home,
           xfer.req.col,
           place,
           read_line(
               key
           ) & 64'hffff_ffff_ffff_ffff,
           expected_data(
               xfer.home, xfer.req.col
           ) & 64'hffff_ffff_ffff_ffff
           ));
    end
  end
endtask

task automatic flush_row(row_addr_t row);
  for (int index = 0; index < fe_xfers.size(); index++) begin
    if (make_row(
            bank_of(
                fe_xfers[index].req.rank, fe_xfers[index].req.bg, fe_xfers[index].req.ba
            ),
            fe_xfers[index].req.row
        ) == row) begin
      perform_xfer(index);
      index--;
    end
  end
endtask

task automatic request_front_end();
  // The front end may hold transfers back, but not without limit
  if (fe_xfers.size() != 0 && (chance(p_perform) || fe_xfers.size() > 64)) perform_xfer(0);
  out_ready <= chance(p_out_ready) && !fe_block;
endtask

// Front end of the metadata port
task automatic meta_accept();
  held_t entry;
  int key;
  row_addr_t row;
  key = line_key(meta_req.addr);
  row = row_of_line(meta_req.addr);
  meta_accepted++;
  foreach (held[index]) begin
    if (held[index].req.tag == meta_req.tag && held[index].kind != FE_LOST) begin
      fail($sformatf("metadata tag %0d reused while outstanding", meta_req.tag));
    end
    if (held[index].req.addr == meta_req.addr && held[index].kind != FE_LOST) begin
      fail($sformatf("two metadata requests to line %h", meta_req.addr));
    end
  end

  // Rules 1 and 2: earlier transfers to the row go first
  flush_row(row);
  if (meta_req.burst == BURST_FIRST || meta_req.burst == BURST_NONE) begin
    obs_queue.push_back('{cmd: CMD_ACT, src: SRC_META, rank: meta_req.addr.rank,
                        bg: meta_req.addr.bg, ba: meta_req.addr.ba, row: meta_req.addr.row});
  end

  entry.req = meta_req;
  entry.kind = FE_NORMAL;
  entry.status = chance(p_corrected) ? RSP_CORRECTED : RSP_OK;
  entry.due = cycle + 6 + $urandom_range(max_latency);
  if (meta_req.op == META_RD && line_bad.exists(key) && line_bad[key]) begin
    line_read_bad[key] = 1'b1;
    case (bad_kind)
      BAD_UNCORR:   entry.status = RSP_UNCORR;
      BAD_POISONED: entry.status = RSP_POISONED;
      default: begin
        entry.kind = FE_LATE;
        entry.due  = cycle + META_TIMEOUT + 100 + $urandom_range(100);
      end
    endcase
  end else if ($urandom_range(999) < p_lost) begin
    entry.kind = FE_LOST;
    entry.due  = cycle + META_TIMEOUT + $urandom_range(200);
  end else if ($urandom_range(999) < p_late) begin
    entry.kind = FE_LATE;
    entry.due  = cycle + META_TIMEOUT + 100 + $urandom_range(200);
  end
  held.push_back(entry);
endtask

task automatic meta_perform(meta_req_t req, output logic [LINE_BITS-1:0] data,
                            inout rsp_status_e status);
  int key;
  key  = line_key(req.addr);
  data = read_line(key);
  if (req.op == META_WR) begin
    for (int unsigned index = 0; index < LINE_BYTES; index++) begin
      if (req.mask[index]) data[8*index+:8] = req.data[8*index+:8];
    end
    mem[key] = data;
    line_poison[key] = req.poison;
    if (&req.mask) line_bad[key] = 1'b0;
    data = {LINE_BITS / 32{$urandom}};
  end else if (line_poison.exists(key) && line_poison[key] && status != RSP_UNCORR) begin
    status = RSP_POISONED;
  end else if (status == RSP_UNCORR || status == RSP_POISONED) begin
    data = {LINE_BITS / 32{$urandom}};
  end
endtask

task automatic meta_front_end();
  if (meta_req_valid && meta_req_ready) meta_accept();
  meta_req_ready <= chance(p_fe_ready);

  if (meta_rsp_valid && meta_rsp_ready) fe_rsp_valid = 1'b0;

  // Lost requests land or vanish without a response
  for (int index = held.size() - 1; index >= 0; index--) begin
    if (held[index].kind == FE_LOST && cycle >= held[index].due) begin
      logic [LINE_BITS-1:0] data;
      rsp_status_e status;
      status = RSP_OK;
      if (chance(50)) meta_perform(held[index].req, data, status);
      held.delete(index);
    end
  end

  if (!fe_rsp_valid) begin
    int candidates[$];
    meta_rsp_t rsp;
    foreach (held[index]) begin
      if (held[index].kind != FE_LOST && cycle >= held[index].due) candidates.push_back(index);
    end
    if (candidates.size() != 0) begin
      int pick;
      rsp_status_e status;
      pick = candidates[$urandom_range(candidates.size()-1)];
      status = held[pick].status;
      rsp.tag = held[pick].req.tag;
      meta_perform(held[pick].req, rsp.data, status);
      rsp.status = status;
      held.delete(pick);
      meta_rsp <= rsp;
      fe_rsp_valid = 1'b1;
    end
  end
  meta_rsp_valid <= fe_rsp_valid;
  meta_idle <= (held.size() == 0) && !fe_rsp_valid;
  if (due_query_valid) due_hit <= due_rows.exists(row_key(due_query));
  else due_hit <= 1'b0;
endtask

// Observed stream: a REFab per rank every ref_gap cycles, and the metadata ACTs
task automatic drive_obs();
  obs_t item;
  for (int unsigned index = ADMIT_LAG - 1; index > 0; index--) begin
    refs_done_hist[index] = refs_done_hist[index-1];
  end
  refs_done_hist[0] = refs_done_now();
  if (refs_enable && (cycle % (ref_gap / NUM_RANKS)) == 0) begin
    item = '{
        cmd: CMD_REFAB,
        src: SRC_DEMAND,
        rank: rank_t'((cycle / (ref_gap / NUM_RANKS)) % NUM_RANKS),
        bg: '0,
        ba: '0,
        row: '0
    };
    obs_queue.push_front(item);
  end
  if (obs_queue.size() != 0) begin
    item = obs_queue.pop_front();
    obs <= item;
    obs_valid <= 1'b1;
    if (item.cmd == CMD_REFAB && refs_epoch[item.rank] < 32'hffff) begin
      refs_epoch[item.rank]++;
      ref_units[item.rank] += BANKS_PER_GROUP;
    end
  end else begin
    obs_valid <= 1'b0;
  end
endtask

// Epoch boundaries when every rank has its REFs, as rhm_epoch makes them
task automatic drive_epoch(bit forced);
  bit reached;
  reached = 1'b1;
  for (int unsigned rank = 0; rank < NUM_RANKS; rank++) begin
    if (refs_epoch[rank] < cfg.refs_per_epoch) reached = 1'b0;
  end
  if ((reached || forced) && !epoch.boundary) begin
    epoch_info_t next;
    next = epoch;
    next.epoch = epoch.epoch + 1;
    next.boundary = 1'b1;
    if (boundaries_left_failsafe != 0) boundaries_left_failsafe--;
    next.failsafe = boundaries_left_failsafe != 0;
    next.failsafe_entry = 1'b0;
    epoch <= next;
    refs_epoch = '{default: 0};
    ref_units = '{default: 0};
    refs_done_hist = '{default: 0};
    model_boundary(next.epoch);
  end else begin
    epoch_info_t next;
    next = epoch;
    next.boundary = 1'b0;
    next.failsafe_entry = 1'b0;
    epoch <= next;
  end
endtask

task automatic model_boundary(epoch_t value);
  for (int unsigned half = 0; half < 2; half++) begin
    if (half_state[half] == HALF_WAIT) half_state[half] = HALF_FREE;
    else if (half_state[half] == HALF_USE) half_state[half] = HALF_DRAIN;
  end
  // A half still draining or clearing when its epoch comes takes no move in that epoch
  half_skip = half_state[half_of_epoch(value)] == HALF_DRAIN ||
      half_state[half_of_epoch(value)] == HALF_CLEAR;
  if (verbose) begin
    $display("[%0d] boundary to epoch %0d, halves %s %s", cycle, value, half_state[0].name(),
             half_state[1].name());
  end
  foreach (qjobs[id]) qjobs[id].boundary_seen = 1'b1;
  mv_boundary_seen = 1'b1;
endtask

// Jobs playing rhm_mitq, and the victim-refresh sink playing rhm_vref
function automatic int free_job_id();
  int start;
  start = $urandom_range(NUM_IDS - 1);
  for (int step = 0; step < NUM_IDS; step++) begin
    int id;
    id = (start + step) % NUM_IDS;
    if (!qjobs.exists(id) && !pass_jobs.exists(id)) return id;
  end
  return -1;
endfunction

task automatic job_generate();
  mit_job_t  item;
  row_addr_t home;
  row_addr_t place;
  if (!job_enable || job_queue.size() != 0 || !chance(p_job) || hot_rows.size() == 0) return;
  home  = hot_rows[$urandom_range(hot_rows.size()-1)];
  place = chance(p_job_home) ? home : location_of(home);
  if (chance(5)) place = slot_location(slot_t'($urandom_range(SLOTS - 1)), cfg.quar_base);
  item = '0;
  item.bank = bank_of_row(place);
  item.row = place.row;
  item.count = count_t'($urandom_range(200, 255));
  item.epoch = epoch.epoch;
  item.kind = MIT_QUAR;
  job_queue.push_back(item);
endtask

// What a waiting job may see when it is decided, over its whole wait
task automatic update_jobs();
  row_addr_t home;
  foreach (qjobs[id]) begin
    if (qjobs[id].moved || qjobs[id].refused) continue;
    qjobs[id].admit &= admit_sure();
    qjobs[id].refuse &= refuse_sure();
    qjobs[id].holds &= holds_data(make_row(qjobs[id].job.bank, qjobs[id].job.row), home);
  end
endtask

task automatic job_drive();
  row_addr_t home;
  // The job register empties when the engine takes its job, and only then
  // can a hold belong to that job. A return may run while a job waits there.
  if (register_job >= 0 && job_ready) begin
    if (qjobs.exists(register_job)) begin
      qjobs[register_job].taken = 1'b1;
      qjobs[register_job].holds_at_take = holds_started;
    end
    register_job = -1;
  end

  // Transfers of the previous cycle
  if (job_valid) begin
    qjob_t entry;
    entry.job = job;
    entry.epoch = epoch.epoch;
    entry.moved = 1'b0;
    entry.admit = admit_sure();
    entry.refuse = refuse_sure();
    entry.holds = holds_data(make_row(job.bank, job.row), home);
    entry.boundary_seen = 1'b0;
    entry.taken = 1'b0;
    entry.left = 1'b0;
    entry.refused = 1'b0;
    entry.holds_at_take = 0;
    qjobs[int'(job.id)] = entry;
    register_job = int'(job.id);
    void'(job_queue.pop_front());
    jobs_sent++;
    job_pending <= 1'b0;
    job_wait = 0;
  end else if (job_pending) begin
    job_wait++;
  end
  if (mitq_vref_valid && mitq_vref_ready) begin
    pass_jobs[int'(mitq_vref.id)] = mitq_vref;
    mitq_vref_valid <= 1'b0;
    jobs_sent++;
  end

  // A job that the quarantine does not take goes to victim refresh
  if (job_pending && !job_valid && job_wait > job_patience && !(mitq_vref_valid && !mitq_vref_ready)) begin
    mit_job_t item;
    item = job;
    item.kind = MIT_VREF;
    if (refuse_sure()) jobs_not_admitted++;
    job_pending <= 1'b0;
    job_wait = 0;
    void'(job_queue.pop_front());
    mitq_vref <= item;
    mitq_vref_valid <= 1'b1;
  end else if (!job_pending && !job_valid && job_queue.size() != 0 && !mitq_vref_valid) begin
    int id;
    id = free_job_id();
    if (id >= 0) begin
      mit_job_t item;
      item = job_queue[0];
      item.id = job_id_t'(id);
      job_queue[0] = item;
      job <= item;
      job_pending <= 1'b1;
      job_wait = 0;
      // Table rows and a share of the rest go straight to victim refresh
      if (table_row(item.row) || chance(p_pass_job)) begin
        item.kind = MIT_VREF;
        void'(job_queue.pop_front());
        job_pending <= 1'b0;
        mitq_vref <= item;
        mitq_vref_valid <= 1'b1;
      end
    end
  end
endtask

task automatic vref_sink();
  if (vref_valid && vref_ready) begin
    int id;
    id = int'(vref.id);
    jobs_out++;
    if (vref.kind != MIT_VREF) fail($sformatf("job %0d left with kind %0d", id, vref.kind));
    if (pass_jobs.exists(id)) begin
      if (vref != pass_jobs[id]) fail($sformatf("passed job %0d changed", id));
      pass_jobs.delete(id);
    end else if (qjobs.exists(id)) begin
      qjob_t entry;
      row_addr_t place;
      row_addr_t home;
      mit_job_t expected;
      entry = qjobs[id];
      place = make_row(entry.job.bank, entry.job.row);
      if (vref.bank != entry.job.bank || vref.row != entry.job.row) begin
        fail($sformatf("job %0d left for %h, taken for %h", id, make_row(vref.bank, vref.row), place
             ));
      end
      expected = entry.job;
      expected.kind = MIT_VREF;
      if (vref != expected) fail($sformatf("job %0d left changed", id));
      // The job leaves once, as soon as the engine takes it, whatever it decides
      if (entry.left) fail($sformatf("job %0d left twice", id));
      if (!entry.taken) fail($sformatf("job %0d left before the engine took it", id));
      qjobs[id].left = 1'b1;
      if (entry.moved) begin
        if (mv_active && mv_job == id) mv_vref_seen = 1'b1;
        else fail($sformatf("job %0d left after its move ended", id));
      end else if (entry.refused) begin
        refused_job(id);
      end
    end else begin
      fail($sformatf("job %0d left but was never taken", id));
    end
  end
  vref_ready <= chance(p_vref_ready);
endtask

// A refusal is legal only when the model allows it
task automatic refused_job(int id);
  row_addr_t place;
  place = make_row(qjobs[id].job.bank, qjobs[id].job.row);
  refusals++;
  if (qjobs[id].admit && qjobs[id].holds) begin
    fail($sformatf("job %0d for %h refused with room and time left", id, place));
  end
  qjobs.delete(id);
endtask

// The engine decides a job when the lookup read of its location completes.
// Only the moment and the job are taken from inside; the model judges the
// decision.
task automatic watch_decision();
  int id;
  if (u_quar.state_q != 2 || !u_quar.ptr_done) return;
  id = int'(u_quar.move_mit_q.id);
  if (!qjobs.exists(id) || u_quar.allocate) return;
  qjobs[id].refused = 1'b1;
  if (qjobs[id].left) refused_job(id);
endtask

// Warm-start repairs: every FPT repair is acknowledged before an RPT repair
task automatic warm_order(meta_creq_t req);
  bit mirror;
  int unsigned part;
  if (is_fpt_row(req.addr.row, mirror, part)) begin
    warm_fpt_open++;
    if (warm_rpt_started) fail("warm start wrote FPT after an RPT repair");
  end else if (is_rpt_row(req.addr.row, mirror)) begin
    warm_rpt_started = 1'b1;
    warm_rpt_writes++;
    if (warm_fpt_open != 0) fail("warm start wrote RPT while an FPT repair was outstanding");
  end
endtask

// Client-side view of pointer writes, copies and their acknowledgements
task automatic check_entry(bit fpt, row_addr_t home, int slot, logic [31:0] value,
                           logic [31:0] allowed_new, bit new_valid);
  logic [31:0] current;
  current = fpt ? model_fpt(home) : model_rpt(slot);
  if (value == current) return;
  if (new_valid && value == allowed_new) return;
  if (fpt) fail($sformatf("FPT[%h] written %h, model holds %h", home, value, current));
  else fail($sformatf("RPT[%0d] written %h, model holds %h", slot, value, current));
endtask

task automatic pointer_write(meta_creq_t req, bit init_client);
  bit mirror;
  int unsigned part;
  for (int unsigned entry = 0; entry < PTR_PER_LINE; entry++) begin
    logic [31:0] value;
    if (req.mask[4*entry+:4] == 4'h0) continue;
    if (req.mask[4*entry+:4] != 4'hf) fail($sformatf("pointer write with partial entry mask"));
    value = req.data[32*entry+:32];
    if (is_fpt_row(req.addr.row, mirror, part)) begin
      row_addr_t home;
      logic [31:0] target;
      home   = fpt_home(req.addr, mirror, part, entry);
      target = 0;
      if (mv_active && home == mv_row) begin
        fpt_entry_t new_entry;
        new_entry = '0;
        if (mv_kind != MOVE_RETURN) begin
          new_entry.valid = 1'b1;
          new_entry.slot  = slot_t'(mv_to_slot);
        end
        target = new_entry;
        if (mv_rpt_acked < 2 && mv_kind != MOVE_RETURN) begin
          fail($sformatf("FPT[%h] written before both RPT[%0d] acknowledgements", home, mv_to_slot
               ));
        end
        if (mv_kind != MOVE_RETURN && !mv_to_known) fail("FPT written before the copy");
        mv_fpt_issued++;
        step_event(5);
      end
      check_entry(1'b1, home, 0, value, target, mv_active && home == mv_row);
    end else if (is_rpt_row(req.addr.row, mirror)) begin
      int slot;
      logic [31:0] target;
      bit allowed;
      slot = rpt_slot(req.addr, mirror, entry);
      target = 0;
      allowed = 1'b0;
      if (slot >= SLOTS) begin
        if (value != 0) fail($sformatf("RPT entry %0d beyond the slots written %h", slot, value));
        continue;
      end
      if (mv_active && mv_kind != MOVE_RETURN && slot == mv_to_slot && mv_to_known) begin
        rpt_entry_t new_entry;
        new_entry = '0;
        new_entry.valid = 1'b1;
        new_entry.home = mv_row;
        target = new_entry;
        allowed = 1'b1;
        if (mv_wr_acked < LINES_PER_ROW) fail("RPT written before the copy write was acknowledged");
        step_event(4);
      end else if (mv_active && slot == mv_from_slot && mv_from_slot >= 0) begin
        target  = 0;
        allowed = 1'b1;
        if (!mv_released) fail($sformatf("old RPT[%0d] cleared before the release", slot));
        mv_old_issued++;
        step_event(8);
      end
      check_entry(1'b0, '0, slot, value, target, allowed);
    end
  end
endtask

task automatic copy_client_request(meta_creq_t req);
  int slot;
  row_addr_t row;
  row = row_of_line(req.addr);
  if (table_row(req.addr.row)) begin
    if (req.op == META_WR && started) pointer_write(req, 1'b0);
    return;
  end
  if (!mv_active) begin
    fail($sformatf("copy %s of row %h outside a move", req.op == META_WR ? "write" : "read", row));
    return;
  end
  if (req.op == META_RD) begin
    if (!mv_hold_empty) fail("copy read issued before hold_empty_o");
    if (row != mv_from) fail($sformatf("copy read of %h, the row is at %h", row, mv_from));
    mv_rd_issued++;
    step_event(2);
  end else begin
    // A job for P that arrived after a return of P's row was chosen
    if (!mv_to_known && mv_kind == MOVE_ONWARD && row == mv_row &&
        half_state[mv_from_slot/SLOTS_PER_HALF] == HALF_DRAIN) begin
      if (qjobs.exists(mv_job)) qjobs[mv_job].moved = 1'b0;
      mv_job  = -1;
      mv_kind = MOVE_RETURN;
    end
    if (!mv_to_known) begin
      slot = slot_of_location(row);
      mv_to = row;
      mv_to_slot = slot;
      mv_to_known = 1'b1;
      check_target();
    end
    if (row != mv_to) fail($sformatf("copy write to %h, the move goes to %h", row, mv_to));
    if (mv_wr_issued >= mv_rd_issued) fail("copy write of a line not yet read");
    mv_wr_issued++;
    step_event(3);
  end
endtask

// The slot a move takes must be the next one of its half
task automatic check_target();
  int unsigned half;
  bit ok;
  if (mv_kind == MOVE_RETURN) begin
    if (mv_to != mv_row) fail($sformatf("return of %h goes to %h", mv_row, mv_to));
    return;
  end
  if (mv_to_slot < 0) begin
    fail($sformatf("move of %h goes to %h, not a slot", mv_row, mv_to));
    return;
  end
  half = mv_to_slot / SLOTS_PER_HALF;
  ok = (mv_to_slot % SLOTS_PER_HALF) >= alloc_next[half] &&
      (mv_to_slot % SLOTS_PER_HALF) <= alloc_next[half] + alloc_skip[half];
  if (half != half_of_epoch(
          epoch.epoch
      ) && !(half == half_of_epoch(
          mv_epoch
      ) && mv_boundary_seen)) begin
    fail($sformatf("move of %h into half %0d in epoch %0d", mv_row, half, epoch.epoch));
  end
  if (!ok)
    fail($sformatf(
         "move of %h takes slot %0d, next of half %0d is %0d",
         mv_row,
         mv_to_slot,
         half,
         alloc_next[half]
         ));
  if (half_skip && half == half_of_epoch(epoch.epoch)) begin
    fail($sformatf("move of %h into half %0d, which was not free when its epoch began", mv_row, half
         ));
  end
  // A move chosen before a boundary took its slot then, so its half was in use
  // at that boundary and drains from it, even when the first write comes later
  if (half != half_of_epoch(epoch.epoch) && half_state[half] == HALF_FREE) begin
    half_state[half] = HALF_DRAIN;
  end
  // A move chosen before a boundary may still go into the half that began to drain there
  if (half_state[half] != HALF_FREE && half_state[half] != HALF_USE &&
      !(half_state[half] == HALF_DRAIN && mv_job >= 0 && mv_boundary_seen)) begin
    fail($sformatf("move of %h into half %0d in state %s", mv_row, half, half_state[half].name()));
  end
  if (occ.exists(mv_to_slot)) fail($sformatf("slot %0d taken while occupied", mv_to_slot));
  if (half_state[half] != HALF_DRAIN) half_state[half] = HALF_USE;
  alloc_next[half] = (mv_to_slot % SLOTS_PER_HALF) + 1;
  alloc_skip[half] = 0;
endtask

task automatic copy_client_response(meta_creq_t req, meta_crsp_t rsp);
  bit mirror;
  int unsigned part;
  if (table_row(req.addr.row)) begin
    if (req.op != META_WR) return;
    if (warm_start_running && is_fpt_row(req.addr.row, mirror, part) && warm_fpt_open != 0) begin
      warm_fpt_open--;
    end
    // A pointer write that timed out is sent again; any other status counts as written
    if (!mv_active || rsp.status == CRSP_TIMEOUT) return;
    for (int unsigned entry = 0; entry < PTR_PER_LINE; entry++) begin
      if (req.mask[4*entry+:4] != 4'hf) continue;
      if (is_rpt_row(req.addr.row, mirror)) begin
        if (rpt_slot(req.addr, mirror, entry) == mv_to_slot && mv_kind != MOVE_RETURN) begin
          mv_rpt_acked++;
        end
        if (rpt_slot(req.addr, mirror, entry) == mv_from_slot && mv_released) mv_old_acked++;
      end else if (is_fpt_row(req.addr.row, mirror, part)) begin
        if (fpt_home(req.addr, mirror, part, entry) == mv_row) mv_fpt_acked++;
      end
    end
  end else if (mv_active && req.op == META_WR &&
               (rsp.status == CRSP_OK || rsp.status == CRSP_CORRECTED)) begin
    mv_wr_acked++;
  end
endtask

task automatic watch_clients();
  if (creq_valid[CLIENT_COPY] && creq_ready[CLIENT_COPY]) begin
    copy_sent[creq[CLIENT_COPY].ctag] = creq[CLIENT_COPY];
    copy_busy[creq[CLIENT_COPY].ctag] = 1'b1;
    copy_client_request(creq[CLIENT_COPY]);
    if (creq[CLIENT_COPY].op == META_WR && warm_start_running) warm_order(creq[CLIENT_COPY]);
  end
  if (crsp_valid[CLIENT_COPY] && crsp_ready[CLIENT_COPY]) begin
    if (!copy_busy[crsp[CLIENT_COPY].ctag]) fail("copy response for an idle ctag");
    copy_busy[crsp[CLIENT_COPY].ctag] = 1'b0;
    copy_client_response(copy_sent[crsp[CLIENT_COPY].ctag], crsp[CLIENT_COPY]);
  end
  if (creq_valid[CLIENT_INIT] && creq_ready[CLIENT_INIT]) begin
    init_sent[creq[CLIENT_INIT].ctag] = creq[CLIENT_INIT];
    init_busy[creq[CLIENT_INIT].ctag] = 1'b1;
    if (!table_row(creq[CLIENT_INIT].addr.row)) fail("init client outside the table rows");
    if (creq[CLIENT_INIT].op == META_WR && started) pointer_write(creq[CLIENT_INIT], 1'b1);
    if (creq[CLIENT_INIT].op == META_WR && warm_start_running) warm_order(creq[CLIENT_INIT]);
  end
  if (crsp_valid[CLIENT_INIT] && crsp_ready[CLIENT_INIT]) begin
    if (!init_busy[crsp[CLIENT_INIT].ctag]) fail("init response for an idle ctag");
    init_busy[crsp[CLIENT_INIT].ctag] = 1'b0;
    copy_client_response(init_sent[crsp[CLIENT_INIT].ctag], crsp[CLIENT_INIT]);
  end
  if (creq_valid[CLIENT_WALK] && creq_ready[CLIENT_WALK]) begin
    bit mirror;
    int unsigned part;
    if (creq[CLIENT_WALK].op != META_RD || !is_fpt_row(
            creq[CLIENT_WALK].addr.row, mirror, part
        )) begin
      fail($sformatf("walk request %h is not an FPT read", creq[CLIENT_WALK].addr));
    end
  end
endtask

// Moves, seen on the control ports between the two units
task automatic step_event(int unsigned step);
  if (step > mv_step) mv_step = step;
  if (reset_armed && int'(step) == reset_step && reset_at == 0) begin
    reset_at = cycle + reset_delay;
  end
endtask

task automatic start_move();
  int found;
  row_addr_t home;
  mv_active = 1'b1;
  mv_row = hold_row;
  mv_from = location_of(hold_row);
  mv_from_slot = slot_of_location(mv_from);
  mv_to_known = 1'b0;
  mv_abandoned = 1'b0;
  mv_to_slot = -1;
  mv_hold_empty = 1'b0;
  mv_vref_seen = 1'b0;
  mv_boundary_seen = 1'b0;
  mv_released = 1'b0;
  mv_installed = 1'b0;
  mv_rd_issued = 0;
  mv_wr_issued = 0;
  mv_wr_acked = 0;
  mv_rpt_acked = 0;
  mv_fpt_issued = 0;
  mv_fpt_acked = 0;
  mv_old_issued = 0;
  mv_old_acked = 0;
  mv_step = 0;
  mv_job = -1;
  found = -1;
  // Only a job taken from the register since the last hold can own this one
  foreach (qjobs[id]) begin
    if (found < 0 && !qjobs[id].moved && !qjobs[id].refused && qjobs[id].taken &&
        qjobs[id].holds_at_take == holds_started && make_row(
            qjobs[id].job.bank, qjobs[id].job.row
        ) == mv_from) begin
      found = id;
    end
  end
  holds_started++;
  if (reserved_row(hold_row.row)) fail($sformatf("move of reserved row %h", hold_row));
  if (found >= 0) begin
    mv_job = found;
    mv_epoch = qjobs[found].epoch;
    mv_boundary_seen = qjobs[found].boundary_seen;
    mv_vref_seen = qjobs[found].left;
    qjobs[found].moved = 1'b1;
    mv_kind = (mv_from_slot >= 0) ? MOVE_ONWARD : MOVE_MIGRATE;
    if (!qcfg.enable) fail($sformatf("migration of %h with migrations disabled", hold_row));
    if (refuse_sure() && qjobs[found].refuse && mv_kind == MOVE_MIGRATE) begin
      fail($sformatf("migration of %h admitted with no copy time left", hold_row));
    end
  end else begin
    mv_kind = MOVE_RETURN;
    if (mv_from_slot < 0) begin
      fail($sformatf("move of %h, which is at home, without a job", hold_row));
    end else if (half_state[mv_from_slot/SLOTS_PER_HALF] != HALF_DRAIN) begin
      fail($sformatf(
           "return of %h from slot %0d of a half that is not draining", hold_row, mv_from_slot));
    end
    mv_to = hold_row;
    mv_to_known = 1'b1;
  end
  step_event(1);
  if (verbose) begin
    $display("[%0d] move %s of %h from %h, epoch %0d, job %0d", cycle, mv_kind.name(), mv_row,
             mv_from, epoch.epoch, mv_job);
  end
endtask

task automatic end_release();
  mv_released = 1'b1;
  step_event(7);
  if (mv_abandoned) return;

  // The model's placement changes at the release
  if (mv_from_slot >= 0) occ.delete(mv_from_slot);
  if (mv_kind == MOVE_RETURN) begin
    loc.delete(row_key(mv_row));
  end else begin
    loc[row_key(mv_row)] = mv_to_slot;
    occ[mv_to_slot] = row_key(mv_row);
  end
endtask

task automatic watch_control();
  if (hold_valid && mv_active && mv_released) begin
    fail($sformatf("hold on %h before the move of %h ended", hold_row, mv_row));
  end
  if (hold_valid && !mv_active) start_move();
  if (mv_active && hold_valid && hold_row != mv_row && !mv_released) begin
    fail("hold_row_o changed during a move");
  end
  if (mv_active && hold_valid && hold_empty) mv_hold_empty = 1'b1;

  // Release: the cycle after the install handshake
  if (mv_active && mv_installed && !mv_released) begin
    if (hold_valid) fail("hold_valid_o still high in the cycle after the install");
    end_release();
  end else if (mv_active && !mv_released && !hold_valid && mv_step >= 1) begin
    fail("hold dropped without an install");
    end_release();
  end

  if (install_valid && install_ready) begin
    if (!mv_active || mv_released) begin
      if (install.kind != INSTALL_FILTER || !warm_start_running) fail("install outside a move");
    end else begin
      if (!hold_valid) fail("install without the hold");
      if (install.row != mv_row)
        fail($sformatf("install of %h during the move of %h", install.row, mv_row));
      if (mv_fpt_issued == 0 && ((mv_from_slot < 0 && install.kind == INSTALL_RETURN) ||
                                 (mv_from_slot >= 0 && install.kind == INSTALL_MOVE &&
                                  int'(install.slot) == mv_from_slot))) begin
        // An abandoned move names the present location, and its slot stays unused
        mv_abandoned = 1'b1;
        abandoned++;
        if (!mv_to_known && mv_kind != MOVE_RETURN && mv_job >= 0) begin
          alloc_skip[half_of_epoch(epoch.epoch)]++;
        end
      end else if (mv_kind == MOVE_RETURN) begin
        if (install.kind != INSTALL_RETURN) fail("return installed with the wrong kind");
      end else begin
        if (install.kind != INSTALL_MOVE || int'(install.slot) != mv_to_slot) begin
          fail($sformatf(
               "install kind %0d slot %0d, expected move to %0d",
               install.kind,
               install.slot,
               mv_to_slot
               ));
        end
        filters_empty = 1'b0;
      end
      if (!mv_abandoned && mv_fpt_acked < 2) fail("install before both FPT acknowledgements");
      if (!mv_abandoned && mv_kind != MOVE_RETURN && mv_rpt_acked < 2) begin
        fail("install before both RPT acknowledgements");
      end
      mv_installed = 1'b1;
      mv_install_cycle = cycle;
      step_event(6);
    end
  end

  // The move ends with its old RPT clears and its victim job
  if (mv_active && mv_released) begin
    bit old_done;
    old_done = (mv_from_slot < 0) || (mv_old_acked >= 2) || mv_abandoned;
    if (old_done && (mv_job < 0 || mv_vref_seen)) begin
      if (mv_job >= 0) qjobs.delete(mv_job);
      step_event(9);
      moves_done[mv_kind]++;
      mv_active = 1'b0;
    end
  end

  // Filter clears: only of a drained half
  if (clear_valid && clear_ready) begin
    int unsigned half;
    half = clear_half;
    if (!host_ready && open) ready_seen_low_in_clear = 1'b1;
    else if (open) fail("req_ready_o high in the cycle a filter clear starts");
    if (started && !warm_start_running) begin
      foreach (occ[slot]) begin
        if (slot / SLOTS_PER_HALF == half)
          fail($sformatf("half %0d cleared with slot %0d occupied", half, slot));
      end
      if (half_state[half] != HALF_DRAIN) begin
        fail($sformatf("half %0d cleared in state %s", half, half_state[half].name()));
      end
    end
    half_state[half] = HALF_CLEAR;
    clears_done++;
    if (verbose) $display("[%0d] clear of half %0d starts", cycle, half);
  end
  if (clear_done) begin
    for (int unsigned half = 0; half < 2; half++) begin
      if (half_state[half] == HALF_CLEAR) begin
        if (verbose) $display("[%0d] clear of half %0d done", cycle, half);
        half_state[half] = HALF_FREE;
        alloc_next[half] = 0;
        alloc_skip[half] = 0;
      end
    end
  end

  // Repairs and fatal pointer errors
  if (repair_valid && repair_ready) begin
    int key;
    key = line_key(repair.bad_line);
    repairs_seen++;
    repair_lines[key] = 1'b1;
    // Two walks can read one bad line before the first repair lands, and both report
    if (!line_read_bad.exists(key)) begin
      fail($sformatf("repair names line %h, which never read bad", repair.bad_line));
    end
    if (repair.good_line.col != repair.bad_line.col || repair.good_line.row == repair.bad_line.row &&
        repair.good_line.rank == repair.bad_line.rank) begin
      fail($sformatf("repair pairs line %h with %h", repair.bad_line, repair.good_line));
    end
  end
  if (remap_err[ERR_PTR_FATAL] || quar_err[ERR_PTR_FATAL]) ptr_fatal_seen++;
  if (remap_loss[LOSS_PTR] || quar_loss[LOSS_PTR]) loss_ptr_seen++;
endtask

// Tables in DRAM against the model
task automatic check_tables_empty();
  int unsigned bad;
  bad = 0;
  for (int unsigned bank = 0; bank < NUM_BANKS; bank++) begin
    for (int unsigned mirror = 0; mirror < 2; mirror++) begin
      for (int unsigned line = 0; line < FPT_LINES; line++) begin
        line_addr_t addr;
        addr = line_addr_t'({
          bank_t'(bank),
          row_t'(cfg.table_base + (mirror ? FPT_MIRROR_ROW_OFFSET :
                             FPT_ROW_OFFSET) + line / LINES_PER_ROW),
          col_t'(line % LINES_PER_ROW)
        });
        if (read_line(line_key(addr)) != '0) begin
          if (bad < 4)
            $display("[%0d] FPT line %h holds %h", cycle, addr, read_line(line_key(addr)));
          bad++;
        end
      end
      for (int unsigned line = 0; line < RPT_LINES; line++) begin
        line_addr_t addr;
        addr = line_addr_t'({
          bank_t'(bank),
          row_t'(cfg.table_base + (mirror ? RPT_MIRROR_ROW_OFFSET : RPT_ROW_OFFSET)),
          col_t'(line)
        });
        if (read_line(line_key(addr)) != '0) begin
          if (bad < 4)
            $display("[%0d] RPT line %h holds %h", cycle, addr, read_line(line_key(addr)));
          bad++;
        end
      end
    end
  end
  if (bad != 0)
    fail($sformatf("%0d pointer lines not empty when the first request was accepted", bad));
endtask

// Every entry of both copies of both tables against the model
task automatic check_tables(string when);
  int unsigned bad;
  bad = 0;
  for (int unsigned bank = 0; bank < NUM_BANKS; bank++) begin
    for (int unsigned mirror = 0; mirror < 2; mirror++) begin
      for (int unsigned line = 0; line < FPT_LINES; line++) begin
        line_addr_t addr;
        logic [LINE_BITS-1:0] data;
        addr = fpt_line(bank_t'(bank), row_t'(line * PTR_PER_LINE), mirror[0], cfg.table_base);
        data = read_line(line_key(addr));
        for (int unsigned entry = 0; entry < PTR_PER_LINE; entry++) begin
          row_addr_t home;
          home = make_row(bank_t'(bank), row_t'(line * PTR_PER_LINE + entry));
          if (data[32*entry+:32] != model_fpt(home)) begin
            if (bad < 4)
              fail($sformatf(
                   "%s: FPT[%h] copy %0d holds %h, expected %h",
                   when,
                   home,
                   mirror,
                   data[32*entry+:32],
                   model_fpt(
                       home
                   )
                   ));
            bad++;
          end
        end
      end
    end
  end
  for (int slot = 0; slot < SLOTS; slot++) begin
    for (int unsigned mirror = 0; mirror < 2; mirror++) begin
      line_addr_t addr;
      logic [LINE_BITS-1:0] data;
      int unsigned entry;
      addr  = rpt_line(slot_t'(slot), mirror[0], cfg.table_base);
      entry = (slot >> BANK_W) % PTR_PER_LINE;
      data  = read_line(line_key(addr));
      if (data[32*entry+:32] != model_rpt(slot)) begin
        if (bad < 4)
          fail($sformatf(
               "%s: RPT[%0d] copy %0d holds %h, expected %h",
               when,
               slot,
               mirror,
               data[32*entry+:32],
               model_rpt(
                   slot
               )
               ));
        bad++;
      end
    end
  end
  if (bad != 0) fail($sformatf("%s: %0d pointer entries differ from the model", when, bad));
endtask

// Every written line of every row at the location the model names
task automatic check_data(string when);
  int unsigned bad;
  bad = 0;
  foreach (shadow[key]) begin
    row_addr_t home;
    col_t col;
    int line;
    home = row_addr_t'(key >> COL_W);
    col  = col_t'(key);
    line = line_key(line_of(location_of(home), col));
    if (read_line(line) != shadow[key]) begin
      if (bad < 4)
        fail($sformatf("%s: row %h col %0d not found at %h", when, home, col, location_of(home)));
      bad++;
    end
  end
endtask

// Placement from the tables after a warm start; the tables must agree
task automatic adopt_tables(row_addr_t moving, row_addr_t from, row_addr_t to, bit moving_valid);
  loc.delete();
  occ.delete();
  for (int slot = 0; slot < SLOTS; slot++) begin
    line_addr_t  addr;
    rpt_entry_t  primary;
    rpt_entry_t  mirror;
    int unsigned entry;
    entry = (slot >> BANK_W) % PTR_PER_LINE;
    addr = rpt_line(slot_t'(slot), 1'b0, cfg.table_base);
    primary = read_line(line_key(addr)) [32*entry+:32];
    addr = rpt_line(slot_t'(slot), 1'b1, cfg.table_base);
    mirror = read_line(line_key(addr)) [32*entry+:32];
    if (primary != mirror) fail($sformatf("warm start: RPT[%0d] copies differ", slot));
    if (primary.valid) begin
      line_addr_t fline;
      fpt_entry_t fpt;
      fpt_entry_t fpt_mirror;
      fline = fpt_line(bank_of_row(primary.home), primary.home.row, 1'b0, cfg.table_base);
      fpt = read_line(line_key(fline)) [32*(primary.home.row%PTR_PER_LINE)+:32];
      fline = fpt_line(bank_of_row(primary.home), primary.home.row, 1'b1, cfg.table_base);
      fpt_mirror = read_line(line_key(fline)) [32*(primary.home.row%PTR_PER_LINE)+:32];
      if (fpt != fpt_mirror) fail($sformatf("warm start: FPT[%h] copies differ", primary.home));
      if (!fpt.valid || int'(fpt.slot) != slot) begin
        fail($sformatf("warm start: RPT[%0d] names %h, whose FPT names %h", slot, primary.home, fpt
             ));
      end
      occ[slot] = row_key(primary.home);
      loc[row_key(primary.home)] = slot;
    end
  end
  // An FPT entry that names a slot is backed by that slot's RPT entry
  for (int unsigned bank = 0; bank < NUM_BANKS; bank++) begin
    for (int unsigned line = 0; line < FPT_LINES; line++) begin
      logic [LINE_BITS-1:0] primary;
      logic [LINE_BITS-1:0] mirror;
      primary = read_line(
          line_key(fpt_line(bank_t'(bank), row_t'(line * PTR_PER_LINE), 1'b0, cfg.table_base)));
      mirror = read_line(
          line_key(fpt_line(bank_t'(bank), row_t'(line * PTR_PER_LINE), 1'b1, cfg.table_base)));
      for (int unsigned entry = 0; entry < PTR_PER_LINE; entry++) begin
        row_addr_t home;
        home = make_row(bank_t'(bank), row_t'(line * PTR_PER_LINE + entry));
        if (primary[32*entry+:32] != mirror[32*entry+:32]) begin
          fail($sformatf("warm start: FPT[%h] copies differ", home));
        end
        if (primary[32*entry+:32] != model_fpt(home)) begin
          fail($sformatf(
               "warm start: FPT[%h] = %h without a matching RPT entry", home, primary[32*entry+:32]
               ));
        end
      end
    end
  end
  if (moving_valid && location_of(moving) != from && location_of(moving) != to) begin
    fail(
        $sformatf(
        "warm start put %h at %h, the move was from %h to %h", moving, location_of(moving), from, to
        ));
  end
  check_data("warm start");

  // Halves that hold rows are drained before they take migrations
  half_state = '{default: HALF_WAIT};
  foreach (occ[slot]) half_state[slot/SLOTS_PER_HALF] = HALF_DRAIN;
  alloc_next = '{default: 0};
  alloc_skip = '{default: 0};
  filters_empty = occ.size() == 0;
endtask

function automatic bit line_rewrite(meta_client_e client);
  return creq_valid[client] && creq_ready[client] && creq[client].op == META_WR &&
      (&creq[client].mask) && table_row(creq[client].addr.row);
endfunction

// STAT_PTR_REPAIR against the whole-line pointer writes that follow it. A
// rewrite that times out is sent again, so a pulse may have several writes.
task automatic check_repair_reports();
  if (line_rewrite(CLIENT_COPY)) repair_writes++;
  if ((started || warm_start_running) && line_rewrite(CLIENT_INIT)) repair_writes++;
  if (quar_stat[STAT_PTR_REPAIR]) repair_pulses++;
  if (repair_pulses > repair_writes + 1) begin
    fail($sformatf("%0d STAT_PTR_REPAIR pulses for %0d line rewrites", repair_pulses,
                   repair_writes));
  end
endtask

// One synchronous step of every model
always @(posedge clk) begin
  cycle++;
  if (cycle > watchdog_cycles) $fatal(1, "watchdog: test %s hung at cycle %0d", test_name, cycle);
  if (verbose && (cycle % 20000) == 0) begin
    $display("[%0d] open %0d, %0d metadata requests accepted, %0d held, idle %0d", cycle, open,
             meta_accepted, held.size(), meta_idle);
  end
  if (!rst_ni) begin
    if (host_ready || out_valid || open || job_take || vref_valid) begin
      fail("a ready, valid or open_o is high in reset");
    end
    repair_pulses = 0;
    repair_writes = 0;
    meta_front_end();
    request_front_end();
  end else begin
    if (!open && host_ready) fail("req_ready_o high while open_o is low");
    if (open && !started) begin
      started   = 1'b1;
      half_skip = 1'b0;
      if (warm_start_running) begin
        warm_start_running = 1'b0;
        adopt_tables(cut_row, cut_from, cut_to, cut_valid);
        if (cut_valid) begin
          int want;
          want = (expect_cut_at >= 0) ? expect_cut_at : cut_expect;
          if ((want == 0 && location_of(
                  cut_row
              ) != cut_from) || (want == 1 && location_of(
                  cut_row
              ) != cut_to)) begin
            fail($sformatf(
                 "warm start put %h at %h, the cut move was from %h to %h",
                 cut_row,
                 location_of(
                     cut_row
                 ),
                 cut_from,
                 cut_to
                 ));
          end
        end
        cut_valid = 1'b0;
      end else begin
        // Requests are accepted from the cycle after open_o rises
        check_tables_empty();
        filters_empty = 1'b1;
        half_state = '{default: HALF_WAIT};
        alloc_next = '{default: 0};
        alloc_skip = '{default: 0};
      end
    end
    if (!open && started) fail("open_o fell after the start");
    watch_clients();
    check_repair_reports();
    watch_control();
    watch_decision();
    check_output();
    host_drive();
    host_generate();
    meta_front_end();
    request_front_end();
    job_drive();
    update_jobs();
    job_generate();
    vref_sink();
    drive_obs();
    drive_epoch(force_boundary);
    force_boundary = 1'b0;
  end
end
