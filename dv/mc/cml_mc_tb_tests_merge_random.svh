  // MERGE READS UNDER RANDOM TRAFFIC

  localparam int CHURN_ROUNDS = 16;
  localparam int CHURN_ROW_BASE = 4000;
  localparam longint CHURN_LIMIT = 200000;

  int churn_waited[SUBCH];  // reads taken while their line waited for its merge read
  int churn_overtaken[SUBCH];  // most older merge reads ahead of one of them for later readers

  // STIMULUS
  function mc_id_t churn_id();
    if ($urandom_range(9) < 7) return mc_id_t'($urandom_range(7));
    return mc_id_t'($urandom());
  endfunction

  function logic [MC_STRB_W-1:0] churn_strobe();
    logic [MC_STRB_W-1:0] mask;
    int kind;
    int first;
    int last;
    kind = $urandom_range(9);
    case (kind)
      0, 1, 2: mask = strobe(STRB_WORDS);
      3, 4, 5: mask = strobe(STRB_RANDOM);
      6, 7: begin
        first = $urandom_range(MC_STRB_W - 1);
        last  = $urandom_range(MC_STRB_W - 1, first);
        mask  = '0;
        for (int b = first; b <= last; b++) mask[b] = 1'b1;
      end
      8: mask = '0;
      default: mask = '1;
    endcase
    return mask;
  endfunction

  // One or two beats at the line, with strobes that never cover the whole line
  function cml_mc_txn churn_partial(input mc_addr_t line, input mc_id_t id);
    cml_mc_txn t;
    int shape;
    t = read_txn(line, 1, MC_BURST_INCR, id);
    shape = $urandom_range(4);
    case (shape)
      0: begin
        t.len = 0;
        t.addr[5] = 1'($urandom());
      end
      1: begin
        t.len = 0;
        t.addr[5:0] = 6'($urandom());
      end
      2: begin
        t.burst   = MC_BURST_WRAP;
        t.addr[5] = 1'($urandom());
      end
      3: t.addr[4:0] = 5'($urandom());
      default: ;
    endcase
    t.is_write = 1;
    fill_beats(t, STRB_FULL);
    foreach (t.wstrb[i]) t.wstrb[i] = churn_strobe();
    if (t.burst == MC_BURST_INCR) t.wstrb[0] &= ~((MC_STRB_W'(1) << t.addr[4:0]) - 1);
    if (t.len == 1 && &t.wstrb[0] && &t.wstrb[1]) begin
      t.wstrb[$urandom_range(1)][$urandom_range(MC_STRB_W-1)] = 1'b0;
    end
    return t;
  endfunction

  task churn_wait_port(input int port);
    longint start;
    start = cycle_count;
    forever begin
      if (port_pending(port) == 0) break;
      if (cycle_count - start > CHURN_LIMIT)
        tb_fail($sformatf("port %0d not idle after %0d cycles", port, CHURN_LIMIT));
      @(posedge clk);
    end
  endtask

  // wait_idle and wait_writes_issued watch both ports, so each port thread settles its own
  task churn_settle(input int s);
    longint start;
    longint last;
    start = cycle_count;
    churn_wait_port(s);
    repeat (2000) @(posedge clk);
    forever begin
      last = -1;
      for (int b = 0; b < DBANKS; b++) if (last_wr_cycle[s][b] > last) last = last_wr_cycle[s][b];
      if (cycle_count - last > 1000) break;
      if (cycle_count - start > CHURN_LIMIT)
        tb_fail($sformatf("subchannel %0d still issuing writes after %0d cycles", s, CHURN_LIMIT));
      @(posedge clk);
    end
  endtask

  // Reads of a written line wait for its B
  task churn_read(input int port, input mc_addr_t line, input cml_mc_txn write,
                  ref cml_mc_txn reads[$], ref int read_target[$], input int target);
    cml_mc_txn t;
    if (write != null) wait_done(write);
    t = random_shape(line, 0, churn_id());
    reads.push_back(t);
    read_target.push_back(target);
    push(port, t);
  endtask

  // ROUNDS
  // Partial writes to many rows of one to three banks, most of them in one bank, with reads of
  // the written lines and of other rows of those banks. Order 0 sends the later reads in random
  // order, order 1 the readers of young entries first and order 2 those of old entries first.
  task churn_round(input int port, input int round, input int order);
    int banks[$];
    int extra_banks;
    int bank;
    int row;
    int count;
    int readers;
    int others_count;
    int hot_pct;
    bit others_first;
    int sort_keys[$];
    int plan[$];  // target of each later read, -1 - k for other line k
    mc_addr_t targets[$];
    mc_addr_t others[$];
    cml_mc_txn first_write[$];
    cml_mc_txn reads[$];
    int read_target[$];
    longint merge_rd[$];
    int waited_count;
    int overtaken;
    int most_overtaken;
    longint longest;
    string longest_read;

    // Banks and lines
    banks.push_back($urandom_range(DBANKS - 1));
    extra_banks = $urandom_range(2);
    repeat (extra_banks) begin
      do bank = $urandom_range(DBANKS - 1); while (bank inside {banks});
      banks.push_back(bank);
    end
    count = 36 + $urandom_range(11);
    others_count = 12 + $urandom_range(16);
    hot_pct = (banks.size() == 1) ? 100 : 50 + 10 * $urandom_range(4);
    others_first = order != 0 && $urandom_range(1) == 0;
    row = CHURN_ROW_BASE + 200 * round;
    for (int k = 0; k < count; k++) begin
      bank = ($urandom_range(99) < hot_pct) ? banks[0] : banks[$urandom_range(banks.size()-1)];
      targets.push_back(line_addr(port, bank, row + k, $urandom_range(127)));
    end
    for (int k = 0; k < others_count; k++) begin
      bank = banks[$urandom_range(banks.size()-1)];
      others.push_back(line_addr(port, bank, row + 100 + k, $urandom_range(127)));
    end

    // Lines settled in DRAM, so that each first partial write takes an entry and reads its line
    foreach (targets[k]) push(port, write_txn(targets[k], 1, MC_BURST_INCR, churn_id()));
    foreach (others[k]) push(port, write_txn(others[k], 1, MC_BURST_INCR, churn_id()));
    churn_settle(port);
    dfi_log[port].delete();

    // Write-heavy phase
    for (int k = 0; k < count; k++) begin
      if ($urandom_range(99) < 15) begin
        if ($urandom_range(1) == 0) begin
          churn_read(port, others[$urandom_range(others_count-1)], null, reads, read_target, -1);
        end else begin
          int later;
          later = $urandom_range(count - 1, k);
          churn_read(port, targets[later], null, reads, read_target, later);
        end
      end
      if (k > 0 && $urandom_range(99) < 12) begin
        int earlier;
        earlier = $urandom_range(k - 1);
        churn_read(port, targets[earlier], first_write[earlier], reads, read_target, earlier);
      end
      first_write.push_back(churn_partial(targets[k], churn_id()));
      push(port, first_write[k]);
      if (k > 0 && $urandom_range(99) < 10)
        push(port, churn_partial(targets[$urandom_range(k)], churn_id()));
    end

    // Read-heavy phase
    for (int k = 0; k < count; k++) begin
      readers = 1 + $urandom_range(2);
      repeat (readers) begin
        case (order)
          0: sort_keys.push_back($urandom_range(4 * count));
          1: sort_keys.push_back(4 * (count - k) + $urandom_range(12));
          default: sort_keys.push_back(4 * k + $urandom_range(12));
        endcase
        plan.push_back(k);
      end
    end
    for (int k = 0; k < others_count; k++) begin
      sort_keys.push_back(others_first ? $urandom_range(8) : $urandom_range(4 * count));
      plan.push_back(-1 - k);
    end
    for (int i = 1; i < sort_keys.size(); i++) begin
      for (int j = i; j > 0 && sort_keys[j-1] > sort_keys[j]; j--) begin
        int swap;
        swap = sort_keys[j];
        sort_keys[j] = sort_keys[j-1];
        sort_keys[j-1] = swap;
        swap = plan[j];
        plan[j] = plan[j-1];
        plan[j-1] = swap;
      end
    end
    foreach (plan[i]) begin
      if (plan[i] < 0) begin
        churn_read(port, others[-1-plan[i]], null, reads, read_target, -1);
      end else begin
        churn_read(port, targets[plan[i]], first_write[plan[i]], reads, read_target, plan[i]);
      end
      if ($urandom_range(99) < 5)
        push(port, churn_partial(targets[$urandom_range(count-1)], churn_id()));
    end
    churn_wait_port(port);

    // Reads that waited for their merge read, and the older merge reads that went first
    foreach (targets[k]) begin
      merge_rd.push_back(first_command(port, CMD_RD, CMD_RDA, targets[k], first_write[k].t_addr));
    end
    waited_count = 0;
    most_overtaken = 0;
    longest = -1;
    foreach (reads[i]) begin
      int k;
      bit waited;
      k = read_target[i];
      waited = k >= 0 && reads[i].t_addr > first_write[k].t_last && merge_rd[k] >= 0 &&
          reads[i].t_addr < merge_rd[k];
      if (reads[i].t_last - reads[i].t_addr > longest) begin
        longest = reads[i].t_last - reads[i].t_addr;
        longest_read = reads[i].describe();
        if (waited) longest_read = {longest_read, ", served from an entry"};
      end
      if (!waited) continue;
      waited_count++;
      overtaken = 0;
      foreach (targets[m]) begin
        longint earliest;
        if (first_write[m].t_last >= first_write[k].t_last) continue;
        if (merge_rd[m] <= reads[i].t_addr || merge_rd[m] >= merge_rd[k]) continue;
        earliest = -1;
        foreach (reads[j]) begin
          if (read_target[j] == m && reads[j].t_addr > first_write[m].t_last &&
              (earliest < 0 || reads[j].t_addr < earliest))
            earliest = reads[j].t_addr;
        end
        if (earliest > reads[i].t_addr) overtaken++;
      end
      if (overtaken > most_overtaken) most_overtaken = overtaken;
    end
    churn_waited[port] += waited_count;
    if (most_overtaken > churn_overtaken[port]) churn_overtaken[port] = most_overtaken;
    tb_note($sformatf(
            "port %0d round %0d order %0d: banks %p, %0d partial lines, %0d reads, %0d waited for their merge read, up to %0d older merge reads ahead of one for later readers, longest wait %0d cycles (%s)",
            port,
            round,
            order,
            banks,
            count,
            reads.size(),
            waited_count,
            most_overtaken,
            longest,
            longest_read
            ));
    if (waited_count == 0) begin
      tb_fail($sformatf(
              "port %0d round %0d: no read waited for a merge read, so the case was not reached",
              port,
              round
              ));
    end
  endtask

  task churn_port(input int port);
    for (int round = 0; round < CHURN_ROUNDS; round++) churn_round(port, round, (round + port) % 3);
  endtask

  // TEST
  task test_merge_random();
    int unsigned limit;
    bit long_rows;
    string name;
    if (!$value$plusargs("age_limit=%d", limit)) limit = 16;
    long_rows = $test$plusargs("long_rows");
    age_limit = limit;
    if (long_rows) begin
      timing.t_rcd = 8'd40;
      timing.t_rp  = 8'd60;
      timing.t_ras = 8'd190;
      timing.t_rc  = 8'd250;
    end
    bring_up();
    name = $sformatf("merge_random_%0d%s", limit, pick(long_rows, "_long_rows", ""));
    dfi_log_on = 1;
    start_bound(name);
    fork
      churn_port(0);
      churn_port(1);
    join
    wait_idle();
    stop_bound($sformatf("%s_longest_read_wait", name));
    dfi_log_on = 0;
    for (int s = 0; s < SUBCH; s++) begin
      tb_note($sformatf(
              "port %0d: %0d reads waited for their merge read, up to %0d older merge reads ahead of one for later readers",
              s,
              churn_waited[s],
              churn_overtaken[s]
              ));
    end
  endtask

  task run_merge_random(input string name, output bit handled);
    handled = 1'b1;
    case (name)
      "merge_random": test_merge_random();
      default: handled = 1'b0;
    endcase
  endtask
