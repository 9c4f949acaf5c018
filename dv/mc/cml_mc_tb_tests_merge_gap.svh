  // MERGE-READ ORDER BEHIND FORWARDED READS: GAPS AND TAILS

  localparam int GAP_PIN_BANK = 22;
  localparam int GAP_PIN_ROW = 400;
  localparam int GAP_ROW = 1200;  // row of partial write k is GAP_ROW + k
  localparam int GAP_YOUNG_ROW = 3000;  // rows of the younger DRAM reads, one each
  localparam int GAP_FULL_BANK = 27;
  localparam int GAP_FULL_ROW = 700;
  localparam int GAP_FULL_LINES = 4;

  cml_mc_txn gap_pin;
  cml_mc_txn gap_writes[$];  // partial writes in the order of their first readers
  cml_mc_txn gap_readers[$];  // the older forwarded reads, then R
  cml_mc_txn gap_young[$];
  cml_mc_txn gap_copies[$];
  mc_addr_t gap_full[$];
  int gap_banks;
  int gap_pins;  // row conflicts ahead of the pin write
  bit gap_feed_on;
  int gap_taken_at_target;  // reads taken and not complete on port 0 in the cycle of R's AR
  bit gap_copy_on;

  // Banks of the partial writes, in different bank groups
  function int gap_bank(input int k);
    case (k % gap_banks)
      0: return 5;
      1: return 18;
      2: return 11;
      default: return 28;
    endcase
  endfunction

  task gap_start(input string name);
    int unsigned value;
    age_limit = 16;
    if ($value$plusargs("age_limit=%d", value)) age_limit = value;
    if ($test$plusargs("long_rows")) begin
      timing.t_rcd = 8'd40;
      timing.t_rp  = 8'd60;
      timing.t_ras = 8'd190;
      timing.t_rc  = 8'd250;
    end
    bring_up();
    dfi_log_on = 1;
    for (int s = 0; s < SUBCH; s++) dfi_log[s].delete();
    start_bound(name);

    // Turns the watchdog's bound check off, so the report shows the whole wait and the end of
    // the test still fails on the longest one
    if ($test$plusargs("measure")) bound_on = 0;
  endtask

  function cml_mc_txn gap_partial(input int bank, input int row);
    cml_mc_txn t;
    t = write_txn(line_addr(0, bank, row, row % 128), 0, MC_BURST_INCR, 9'h020);
    t.wstrb[0] = 32'h0000_FFFF;
    return t;
  endfunction

  // STIMULUS
  // Row conflicts in the pin bank go ahead of a partial write there. Its merge read holds the
  // kept entry of the read queue while the partial writes and their readers are queued. The
  // full-line writes come while reads wait, so their entries stay queued and reads of them are
  // copied at once.
  task gap_chain_writes(input int older, input bit full);
    cml_mc_txn t;
    mc_addr_t  line;
    for (int k = 0; k < gap_pins; k++) begin
      line = line_addr(0, GAP_PIN_BANK, GAP_PIN_ROW + k, k);
      push(0, read_txn(line, 1, MC_BURST_INCR, 9'h030 + mc_id_t'(k)));
    end
    gap_full.delete();
    if (full) begin
      for (int q = 0; q < GAP_FULL_LINES; q++) begin
        gap_full.push_back(line_addr(0, GAP_FULL_BANK, GAP_FULL_ROW + q, 3 * q));
        t = write_txn(gap_full[q], 1, MC_BURST_INCR, 9'h021);
        push(0, t);
      end
    end
    gap_pin = gap_partial(GAP_PIN_BANK, GAP_PIN_ROW + 50);
    push(0, gap_pin);
    gap_writes.delete();
    for (int k = 0; k <= older; k++) begin
      gap_writes.push_back(gap_partial(gap_bank(k), GAP_ROW + k));
      push(0, gap_writes[k]);
    end
    wait_done(gap_pin);
    foreach (gap_writes[k]) wait_done(gap_writes[k]);
  endtask

  // Readers in entry order, R last
  function void gap_chain_reads(input int older);
    cml_mc_txn t;
    gap_readers.delete();
    for (int k = 0; k < older; k++) begin
      t = read_txn(gap_writes[k].addr, 1, MC_BURST_INCR, 9'h080 + mc_id_t'(k));
      gap_readers.push_back(t);
      push(0, t);
    end
    t = read_txn(gap_writes[older].addr, 1, MC_BURST_INCR, 9'h010);
    gap_readers.push_back(t);
    push(0, t);
  endfunction

  // Merge read of entry k for k >= 0, of the pin write for k = -1, -2 for any other ACT
  function int gap_entry_of(input dfi_event_t e);
    if (e.bank == dbank_t'(GAP_PIN_BANK) && e.row == row_t'(GAP_PIN_ROW + 50)) return -1;
    foreach (gap_writes[k]) begin
      if (e.bank == dbank_t'(gap_bank(k)) && e.row == row_t'(GAP_ROW + k)) return k;
    end
    return -2;
  endfunction

  function cml_mc_txn gap_copy_read();
    cml_mc_txn t;
    int count;
    count = gap_copies.size();
    t = read_txn(gap_full[count%GAP_FULL_LINES], 1, MC_BURST_INCR, 9'h180 + mc_id_t'(count % 64));
    gap_copies.push_back(t);
    push(0, t);
    return t;
  endfunction

  // With young set, each ACT of a merge read schedules a younger read of a new row in the bank
  // of the next entry, offset cycles ahead of the RD that tRCD allows. Its ACT then comes just
  // as the kept entry empties, before the next merge read is in the read queue. The ACT of
  // entry burst_entry sends burst reads of the full-line entries at once.
  task gap_feed(input int offset, input bit young, input int burst, input int burst_entry);
    int seen;
    int entry;
    int next;
    int rcd;
    int count;
    longint due[$];
    int due_bank[$];
    bit acted[$];
    mc_addr_t line;
    cml_mc_txn t;
    seen = 0;
    rcd  = (int'(timing.t_rcd) + 3) / 4;
    acted.delete();
    foreach (gap_writes[k]) acted.push_back(0);
    gap_taken_at_target = -1;
    while (gap_feed_on) begin
      @(posedge clk);
      if (gap_taken_at_target < 0 && gap_readers.size() == gap_writes.size() &&
          gap_readers[gap_readers.size()-1].addr_done) begin
        gap_taken_at_target = u_axi0.rd_out.size();
      end
      while (seen < dfi_log[0].size()) begin
        seen++;
        if (dfi_log[0][seen-1].cmd != CMD_ACT) continue;
        entry = gap_entry_of(dfi_log[0][seen-1]);
        if (entry < -1) continue;
        if (entry >= 0) begin
          if (acted[entry]) continue;
          acted[entry] = 1;
        end
        if (entry == burst_entry) repeat (burst) void'(gap_copy_read());
        next = entry + 1;
        if (!young || next >= gap_writes.size()) continue;
        due.push_back(dfi_log[0][seen-1].cycle + longint'(rcd) - longint'(offset));
        due_bank.push_back(gap_bank(next));
      end
      while (due.size() > 0 && due[0] <= cycle_count) begin
        count = gap_young.size();
        line = line_addr(0, due_bank[0], GAP_YOUNG_ROW + count, count % 128);
        t = read_txn(line, 1, MC_BURST_INCR, 9'h100 + mc_id_t'(count % 128));
        gap_young.push_back(t);
        push(0, t);
        void'(due.pop_front());
        void'(due_bank.pop_front());
      end
    end
  endtask

  // Reads of the full-line entries, as many as the port takes, up to most outstanding
  task gap_copy_stream(input int most);
    while (gap_copy_on) begin
      if (port_reads(0) < most) void'(gap_copy_read());
      @(posedge clk);
    end
  endtask

  // Row conflicts in the pin bank keep a read waiting until cycle end_cycle, so that refreshes
  // are postponed to their limit and the later ones fall into the chain
  task gap_warm(input longint end_cycle);
    int k;
    mc_addr_t line;
    k = 0;
    while (cycle_count < end_cycle) begin
      if (port_reads(0) < 3) begin
        line = line_addr(0, GAP_PIN_BANK, GAP_PIN_ROW + 100 + k % 32, k % 128);
        push(0, read_txn(line, 1, MC_BURST_INCR, 9'h0C0 + mc_id_t'(k % 16)));
        k++;
      end
      @(posedge clk);
    end
  endtask

  // Commands of subchannel 0 in a window, for +gap_log
  function void gap_dump(input longint from, input longint to);
    dfi_event_t e;
    string label;
    int row;
    foreach (dfi_log[0][i]) begin
      e = dfi_log[0][i];
      if (e.cycle < from || e.cycle > to) continue;
      row = int'(e.row);
      if (row >= GAP_YOUNG_ROW) label = $sformatf("young %0d", row - GAP_YOUNG_ROW);
      else if (row >= GAP_ROW) label = $sformatf("entry %0d", row - GAP_ROW);
      else label = $sformatf("row %0d", row);
      if (e.cmd inside {CMD_ACT, CMD_RD, CMD_RDA, CMD_WR, CMD_WRA, CMD_PRE}) begin
        label = $sformatf("bank %0d %s", e.bank, label);
      end else begin
        label = "";
      end
      tb_note($sformatf("  %0d.%0d %s %s", e.cycle, e.phase, e.cmd.name(), label));
    end
  endfunction

  // RESULTS
  // Merge RD of each entry after its B, the gaps between them in reader order, and how many
  // younger reads of the next entry's bank were pending, or had their ACT, in the cycle of a
  // merge RD or the two after it
  task gap_report(input string name, input bit young);
    dfi_event_t e;
    dbank_t bank;
    longint rd[$];
    longint pin_rd;
    longint previous;
    longint gap;
    longint widest;
    longint total;
    int in_gap;
    int pending_in_gap;
    int out_of_order;
    int refreshes;
    int copies_ahead;
    int full_reads;
    cml_mc_txn target;
    pin_rd = first_command(0, CMD_RD, CMD_RDA, gap_pin.addr, gap_pin.t_last);
    target = gap_readers[gap_readers.size()-1];
    if ($test$plusargs("gap_log")) gap_dump(target.t_addr - 40, target.t_last);
    foreach (gap_writes[k]) begin
      rd.push_back(first_command(0, CMD_RD, CMD_RDA, gap_writes[k].addr, gap_writes[k].t_last));
      if (rd[k] < 0) tb_fail($sformatf("%s: no merge read of partial write %0d", name, k + 1));
      if (count_commands(
              0, CMD_RD, CMD_RDA, gap_writes[k].addr, gap_writes[k].t_last, gap_readers[k].t_last
          ) != 1) begin
        tb_fail($sformatf(
                "%s not reached: %s was not served from its entry", name, gap_readers[k].describe()
                ));
      end
    end
    if (pin_rd < gap_readers[0].t_addr) begin
      tb_fail($sformatf("%s not reached: the kept entry was free at the first reader's AR", name));
    end

    widest = 0;
    total = 0;
    in_gap = 0;
    pending_in_gap = 0;
    out_of_order = 0;
    previous = pin_rd;
    foreach (rd[k]) begin
      gap = rd[k] - previous;
      if (gap <= 0) out_of_order++;
      if (gap > widest) widest = gap;
      total += gap;
      bank = dbank_t'(gap_bank(k));
      foreach (dfi_log[0][i]) begin
        e = dfi_log[0][i];
        if (e.cmd == CMD_ACT && e.bank == bank && e.row >= row_t'(GAP_YOUNG_ROW) &&
            e.cycle >= previous && e.cycle <= previous + 2) begin
          in_gap++;
          break;
        end
      end
      foreach (gap_young[i]) begin
        if (bank_of(gap_young[i].addr) == int'(bank) && gap_young[i].t_addr <= previous + 2 &&
            gap_young[i].t_last > previous) begin
          pending_in_gap++;
          break;
        end
      end
      previous = rd[k];
    end
    refreshes = 0;
    foreach (dfi_log[0][i]) begin
      e = dfi_log[0][i];
      if (e.cmd == CMD_REFAB && e.cycle >= target.t_addr && e.cycle <= target.t_last) refreshes++;
    end
    copies_ahead = 0;
    foreach (gap_copies[i]) begin
      if (gap_copies[i].t_last > rd[rd.size()-1] && gap_copies[i].t_last < target.t_last) begin
        copies_ahead++;
      end
    end
    full_reads = 0;
    foreach (gap_full[q]) begin
      full_reads += count_commands(0, CMD_RD, CMD_RDA, gap_full[q], 0, target.t_last);
    end
    tb_note($sformatf(
            "%s: %0d merge reads after the pin write's at %0d, RD to RD mean %0.1f and widest %0d cycles, %0d out of reader order, %0d with a younger read of their bank pending in the gap and %0d with its ACT there, %0d younger reads, %0d copies",
            name,
            rd.size(),
            pin_rd,
            real'(total) / real'(rd.size()),
            widest,
            out_of_order,
            pending_in_gap,
            in_gap,
            gap_young.size(),
            gap_copies.size()
            ));
    tb_note($sformatf(
            "%s: %s AR %0d, merge RD %0d, last beat %0d, wait %0d, %0d cycles and %0d copies from merge RD to last beat, %0d REFab in the wait, %0d RD of full lines, %0d reads taken and not complete at R's AR",
            name,
            target.describe(),
            target.t_addr,
            rd[rd.size()-1],
            target.t_last,
            target.t_last - target.t_addr,
            target.t_last - rd[rd.size()-1],
            copies_ahead,
            refreshes,
            full_reads,
            gap_taken_at_target
            ));
    if (young && gap_copies.size() == 0 && pending_in_gap == 0) begin
      tb_fail($sformatf("%s not reached: no younger read was pending in a gap between merge reads",
                        name));
    end
    if (gap_copies.size() > 0 && copies_ahead == 0) begin
      tb_fail($sformatf(
              "%s not reached: no copy completed between R's merge RD and its last beat", name));
    end
    figure_max($sformatf("%s_r_wait", name), real'(target.t_last - target.t_addr), "cycles",
               real'(bound_cycles));
  endtask

  // TESTS
  task gap_run(input string name, input bit young, input int burst, input int burst_back,
               input int stream);
    int unsigned value;
    int older;
    int offset;
    int burst_entry;
    int warm;  // cycles of row conflicts from normal mode, so refreshes fall into the wait
    string feed;
    offset = 3;
    warm   = 0;

    // The read queue has 30 host entries, so three stay free for the younger reads
    older  = young ? 27 : 29;
    if ($value$plusargs("older=%d", value)) older = value;
    if ($value$plusargs("burst_back=%d", value)) burst_back = value;
    burst_entry = older - burst_back;
    if ($value$plusargs("offset=%d", value)) offset = value;
    if ($value$plusargs("burst=%d", value)) burst = value;
    if ($value$plusargs("stream=%d", value)) stream = value;
    if ($value$plusargs("warm=%d", value)) warm = value;
    feed = young ? $sformatf("younger reads at offset %0d", offset) : "no younger reads";
    gap_young.delete();
    gap_copies.delete();
    gap_start(name);
    tb_note($sformatf(
            "%s: %0d banks, %0d row conflicts ahead of the pin write, %0d older readers, %0s, %0d copies at the merge ACT of entry %0d, %0d reads outstanding with copies",
            name,
            gap_banks,
            gap_pins,
            older,
            feed,
            burst,
            burst_entry,
            stream
            ));
    if (warm > 0) gap_warm(normal_cycle + longint'(warm));
    gap_chain_writes(older, burst > 0 || stream > 0);
    gap_feed_on = 1;
    gap_copy_on = stream > 0;
    fork
      gap_feed(offset, young, burst, burst_entry);
      begin
        gap_chain_reads(older);
        fork
          if (stream > 0) gap_copy_stream(stream);
          begin
            wait_done(gap_readers[older], 20000);
            gap_feed_on = 0;
            gap_copy_on = 0;
          end
        join
      end
    join
    wait_idle();
    gap_report(name, young);
    stop_bound({name, "_longest_read_wait"});
  endtask

  // Partial writes rotate over four banks (+banks), each with one forwarded read, and R reads
  // the last. A younger read of a new row is timed for each gap between merge reads.
  task test_merge_gap_banks();
    int unsigned value;
    gap_banks = 4;
    if ($value$plusargs("banks=%d", value)) gap_banks = value;
    gap_pins = 4;
    if ($value$plusargs("pins=%d", value)) gap_pins = value;
    gap_run("merge_gap_banks", 1, 0, 0, 0);
  endtask

  // R waits at the end of a chain of merge reads in one bank (+banks for more). Reads of
  // full-line entries are sent in a burst at the ACT of the merge read before R's (+burst_back
  // counts back from R's), so the copy path is full when R's data lands.
  task test_merge_gap_tail();
    int unsigned value;
    gap_banks = 1;
    if ($value$plusargs("banks=%d", value)) gap_banks = value;
    gap_pins = 6;
    if ($value$plusargs("pins=%d", value)) gap_pins = value;
    gap_run("merge_gap_tail", 0, 30, 1, 0);
  endtask

  task run_merge_gap(input string name, output bit handled);
    handled = 1'b1;
    case (name)
      "merge_gap_banks": test_merge_gap_banks();
      "merge_gap_tail": test_merge_gap_tail();
      default: handled = 1'b0;
    endcase
  endtask
