  // MERGE-READ ORDER BEHIND FORWARDED READS

  localparam int ORDER_BANK = 6;
  localparam int ORDER_WRITES = 48;
  localparam int ORDER_AHEAD = 20;
  localparam int ORDER_WRITE_ROW = 1000;
  localparam int ORDER_AHEAD_ROW = 2000;
  localparam logic [MC_STRB_W-1:0] ORDER_STRB = 32'h0000_FFFF;

  // ACTs of the bank in a window, as w<k> for the row of the k-th partial write and a<i> for
  // the row of the i-th read ahead of R, both counted from 1
  function string order_act_labels(input longint from, input longint to);
    string text;
    int row;
    text = "";
    foreach (dfi_log[0][i]) begin
      if (dfi_log[0][i].cycle < from || dfi_log[0][i].cycle > to) continue;
      if (dfi_log[0][i].cmd != CMD_ACT || dfi_log[0][i].bank != dbank_t'(ORDER_BANK)) continue;
      row = int'(dfi_log[0][i].row);
      if (row >= ORDER_WRITE_ROW && row < ORDER_WRITE_ROW + ORDER_WRITES) begin
        text = {text, $sformatf(" w%0d", row - ORDER_WRITE_ROW + 1)};
      end else if (row >= ORDER_AHEAD_ROW && row < ORDER_AHEAD_ROW + ORDER_AHEAD) begin
        text = {text, $sformatf(" a%0d", row - ORDER_AHEAD_ROW + 1)};
      end else begin
        text = {text, $sformatf(" row%0d", row)};
      end
    end
    return text;
  endfunction

  // Read R of ID 0x10 is served from the youngest of 48 one-beat partial writes to 48 rows of
  // one bank, behind 20 whole-line reads of further rows of that bank. The 47 reads that follow
  // R are served from the older entries, and R must still complete within the bound. With
  // +long_rows the rows take tRCD 40, tRP 60, tRAS 190 and tRC 250, and the 20 reads are left
  // out.
  task test_merge_order_bound();
    bit long_rows;
    int ahead_count;
    string variant;
    cml_mc_txn partials[$];
    cml_mc_txn ahead[$];
    cml_mc_txn readers[$];
    cml_mc_txn target;
    cml_mc_txn t;
    mc_addr_t line;
    bit held_at_target[ORDER_WRITES];
    bit held_at_reader[ORDER_WRITES];
    int held;
    int early_merges;
    int reads;
    int most;
    longint merge_cycle;
    longint target_wait;

    long_rows = $test$plusargs("long_rows");
    age_limit = 16;
    if (long_rows) begin
      timing.t_rcd = 8'd40;
      timing.t_rp  = 8'd60;
      timing.t_ras = 8'd190;
      timing.t_rc  = 8'd250;
    end
    ahead_count = long_rows ? 0 : ORDER_AHEAD;
    variant = long_rows ? "merge_order_long_rows" : "merge_order";
    bring_up();
    dfi_log_on = 1;
    dfi_log[0].delete();
    start_bound(variant);

    // Partial writes, each to its own row
    for (int k = 0; k < ORDER_WRITES; k++) begin
      t = write_txn(line_addr(0, ORDER_BANK, ORDER_WRITE_ROW + k, k), 0, MC_BURST_INCR, 9'h020);
      t.wstrb[0] = ORDER_STRB;
      partials.push_back(t);
      push(0, t);
    end
    foreach (partials[k]) wait_done(partials[k]);

    // Reads ahead of R, then R, then the readers of the older entries in write order
    for (int i = 0; i < ahead_count; i++) begin
      line = line_addr(0, ORDER_BANK, ORDER_AHEAD_ROW + i, 64 + i);
      t = read_txn(line, 1, MC_BURST_INCR, 9'h040 + 9'(i));
      ahead.push_back(t);
      push(0, t);
    end
    target = read_txn(partials[ORDER_WRITES-1].addr, 1, MC_BURST_INCR, 9'h010);
    push(0, target);
    for (int k = 0; k < ORDER_WRITES - 1; k++) begin
      t = read_txn(partials[k].addr, 1, MC_BURST_INCR, 9'h080 + 9'(k));
      readers.push_back(t);
      push(0, t);
    end
    readers.push_back(target);
    foreach (readers[k]) wait_done(readers[k]);
    foreach (ahead[i]) wait_done(ahead[i]);
    wait_idle();

    // Entries still queued at R's AR handshake and at the AR of their own read
    held = 0;
    early_merges = 0;
    foreach (partials[k]) begin
      held_at_target[k] = count_commands(0, CMD_WR, CMD_WRA, partials[k].addr, partials[k].t_addr,
                                         target.t_addr - 1) == 0;
      held_at_reader[k] = count_commands(0, CMD_WR, CMD_WRA, partials[k].addr, partials[k].t_addr,
                                         readers[k].t_addr - 1) == 0;
      if (held_at_target[k]) held++;
      early_merges += count_commands(
          0, CMD_RD, CMD_RDA, partials[k].addr, partials[k].t_addr, target.t_addr - 1
      );
    end
    merge_cycle = first_command(0, CMD_RD, CMD_RDA, target.addr, target.t_addr);
    target_wait = target.t_last - target.t_addr;
    tb_note($sformatf(
            "%s: B of the last write %0d, AR of R %0d, %0d entries queued and %0d merge reads done at R's AR, merge RD of R's line %0d, last beat of R %0d, AR of the last reader %0d",
            variant,
            partials[ORDER_WRITES-1].t_last,
            target.t_addr,
            held,
            early_merges,
            merge_cycle,
            target.t_last,
            readers[ORDER_WRITES-2].t_addr
            ));
    tb_note($sformatf(
            "%s: bank %0d ACTs from R's AR to its last beat:%s",
            variant,
            ORDER_BANK,
            order_act_labels(
                target.t_addr, target.t_last
            )
            ));
    tb_note({
            "the kept merge read of the read queue and the release of an entry after its WR are ",
            "not seen at the ports, so neither is checked"
            });

    // With long rows the first entry can be merged and written while the later writes come in,
    // so only the case at reset timing needs all 48 entries queued at R's AR.
    if (!held_at_reader[ORDER_WRITES-1]) tb_fail("not reached: R's line was written before its AR");
    if (!long_rows && held != ORDER_WRITES) begin
      tb_fail($sformatf("not reached: %0d entries queued at R's AR", held));
    end
    foreach (partials[k]) begin
      if (held_at_target[k] && !held_at_reader[k]) begin
        tb_fail($sformatf(
                "not reached: partial line %0d written after R's AR and before its own read", k + 1
                ));
      end
    end

    // A read that finds its entry queued takes no RD of its own
    foreach (readers[k]) begin
      most = held_at_reader[k] ? 1 : 2;
      reads = count_commands(0, CMD_RD, CMD_RDA, partials[k].addr, partials[k].t_addr, cycle_count);
      if (reads < 1 || reads > most) begin
        tb_fail($sformatf(
                "%0d RD of partial line %0d, expected 1 to %0d with its merge read (%s)",
                reads,
                k + 1,
                most,
                readers[k].describe()
                ));
      end
    end
    stop_bound({variant, "_longest_read_wait"});
    figure_max({variant, "_r_wait"}, real'(target_wait), "cycles", real'(bound_cycles));
  endtask

  task run_merge_directed(input string name, output bit handled);
    handled = 1'b1;
    case (name)
      "merge_order_bound": test_merge_order_bound();
      default: handled = 1'b0;
    endcase
  endtask
