  // READS PAST THE AGE LIMIT

  // Row timings of a slower part. tRP is tRC - tRAS and CWL is CL - 2, so tRTW keeps its reset
  // value. CL and CWL lie past the ranges of t_rddata_en and t_phy_wrlat, so those two keep
  // their reset values, as for a PHY that covers the rest of the latency itself.
  function mc_timing_t long_row_timing();
    mc_timing_t t;
    t = TIMING_RESET;
    t.cl = 8'd58;
    t.cwl = 8'd56;
    t.t_rcd = 8'd37;
    t.t_ras = 8'd101;
    t.t_rc = 8'd156;
    t.t_rp = 8'd55;
    t.t_faw = 8'd128;
    t.t_rfc = 10'd835;
    return t;
  endfunction

  // The bound of the specification from the registers as they read back, which must agree with
  // the one the watchdog computes from the values written
  task programmed_bound(output longint bound);
    logic [31:0] timing0;
    logic [31:0] timing1;
    logic [31:0] timing2;
    logic [31:0] timing4;
    logic [31:0] refresh;
    logic [31:0] limit;
    mc_timing_t read_back;
    string read_text;
    string written_text;
    apb_read(REG_TIMING0, timing0);
    apb_read(REG_TIMING1, timing1);
    apb_read(REG_TIMING2, timing2);
    apb_read(REG_TIMING4, timing4);
    apb_read(REG_REFRESH, refresh);
    apb_read(REG_AGE_LIMIT, limit);
    read_back = '0;
    read_back.cwl = timing0[15:8];
    read_back.t_rcd = timing0[23:16];
    read_back.t_rp = timing0[31:24];
    read_back.t_ras = timing1[7:0];
    read_back.t_rc = timing1[15:8];
    read_back.t_rrd_s = timing1[23:16];
    read_back.t_rrd_l = timing1[31:24];
    read_back.t_faw = timing2[7:0];
    read_back.t_ccd_s = timing2[15:8];
    read_back.t_ccd_l = timing2[23:16];
    read_back.t_rtp = timing4[7:0];
    read_back.t_wr = timing4[15:8];
    read_back.t_refi = refresh[15:0];
    read_back.t_rfc = refresh[25:16];
    read_text = bound_fields_text(read_back);
    written_text = bound_fields_text(timing);
    if (limit[11:0] != 12'(age_limit) || read_back != bound_fields(timing)) begin
      tb_fail($sformatf(
              "registers read back AGE_LIMIT %0d %s, written AGE_LIMIT %0d %s",
              limit[11:0],
              read_text,
              age_limit,
              written_text
              ));
    end
    if (!bound_settings_ok(read_back)) begin
      tb_fail(
          $sformatf(
          "read wait bound switched on at settings outside its condition on tREFI (%s)", read_text
          ));
    end
    bound = wait_bound(read_back, longint'(limit[11:0]));
    if (bound != read_wait_bound()) begin
      tb_fail(
          $sformatf(
          "read wait bound %0d from the registers, %0d in the watchdog", bound, read_wait_bound()));
    end
  endtask

  task start_bound(input string what);
    string fields;
    longint row;
    int refreshes;
    programmed_bound(bound_cycles);
    bound_on = 1;
    worst_read_wait = 0;
    fields = bound_fields_text(timing);
    row = row_cycle(timing);
    refreshes = bound_refreshes(timing, longint'(age_limit));
    tb_note($sformatf(
            "%s: AGE_LIMIT %0d, %s, row cycle %0d, %0d refreshes, read wait bound %0d cycles",
            what,
            age_limit,
            fields,
            row,
            refreshes,
            bound_cycles
            ));
  endtask

  task stop_bound(input string name);
    bound_on = 0;
    figure_max(name, real'(worst_read_wait), "cycles", real'(bound_cycles));
  endtask

  function longint first_act(input int s, input int bank, input row_t row, input longint from);
    foreach (dfi_log[s][i]) begin
      if (dfi_log[s][i].cycle >= from && dfi_log[s][i].cmd == CMD_ACT &&
          dfi_log[s][i].bank == dbank_t'(bank) && dfi_log[s][i].row == row) begin
        return dfi_log[s][i].cycle;
      end
    end
    return -1;
  endfunction

  // Read of ID 4 forwarded from partial write W of line A, so it waits for W's merge read. A
  // later read of ID 4 to another row of A's bank waits behind it and passes its age limit, and
  // a read of a third row of that bank comes once the merge read has opened A's row. The merge
  // read is held back first by another partial write whose merge read sits behind row
  // conflicts in its own bank.
  task test_age_forward_merge();
    int conflicts;
    mc_addr_t line_a;
    mc_addr_t line_later;
    mc_addr_t line_third;
    mc_addr_t line_other;
    mc_addr_t lines[$];
    cml_mc_txn other_partial;
    cml_mc_txn partial;
    cml_mc_txn forwarded;
    cml_mc_txn later;
    cml_mc_txn third;
    longint act_cycle;
    longint rd_cycle;
    longint other_rd_cycle;
    age_limit = 32;
    bring_up();
    for (int round = 0; round < 8; round++) begin
      int port;
      int bank;
      int other_bank;
      port = round % 2;
      bank = spread_bank(round + 3);
      other_bank = spread_bank(round + 11);
      conflicts = 4 + round % 5;
      line_a = line_addr(port, bank, 600 + round, 17 + round);
      line_later = line_addr(port, bank, 640 + round, 33 + round);
      line_third = line_addr(port, bank, 680 + round, 49 + round);
      line_other = line_addr(port, other_bank, 720 + round, 65 + round);

      // Lines settled in DRAM, so each partial write takes a new entry and reads its line
      lines = '{line_a, line_later, line_third, line_other};
      foreach (lines[i]) push(port, write_txn(lines[i], 1, MC_BURST_INCR, 9'h0E0));
      for (int k = 0; k < conflicts; k++) begin
        push(port, write_txn(line_addr(port, other_bank, 760 + k, k), 1, MC_BURST_INCR, 9'h0E0));
      end
      wait_idle();
      wait_writes_issued();
      dfi_log_on = 1;
      dfi_log[port].delete();
      start_bound($sformatf("round %0d", round));

      // Row conflicts ahead of the other partial write's merge read
      for (int k = 0; k < conflicts; k++) begin
        push(port, read_txn(line_addr(port, other_bank, 760 + k, k), 1, MC_BURST_INCR, 9'h009));
      end
      other_partial = write_txn(line_other, 0, MC_BURST_INCR, 9'h0E1, STRB_RANDOM);
      push(port, other_partial);
      wait_done(other_partial);
      partial =
          write_txn(line_a, 1, MC_BURST_INCR, 9'h0E2, (round % 2 == 1) ? STRB_WORDS : STRB_RANDOM);
      partial.wstrb[round%2] = '0;
      push(port, partial);
      wait_done(partial);
      forwarded = read_txn(line_a, 1, (round % 3 == 0) ? MC_BURST_WRAP : MC_BURST_INCR, 9'h004);
      push(port, forwarded);
      later = read_txn(line_later, 1, MC_BURST_INCR, 9'h004);
      push(port, later);

      // The third row comes once the merge read has opened A's row
      act_cycle = -1;
      while (act_cycle < 0 && cycle_count - partial.t_last < 4000) begin
        @(posedge clk);
        act_cycle = first_act(port, bank, model.map.row_of(line_a), partial.t_last);
      end
      if (act_cycle < 0) tb_fail($sformatf("round %0d: no ACT of line A's row", round));
      third = read_txn(line_third, 1, MC_BURST_INCR, 9'h007);
      push(port, third);
      wait_done(forwarded);
      wait_done(later);
      wait_done(third);
      wait_idle();
      stop_bound($sformatf("age_forward_merge_round%0d_longest_read_wait", round));

      // The state was reached
      rd_cycle = first_command(port, CMD_RD, CMD_RDA, line_a, partial.t_last);
      other_rd_cycle = first_command(port, CMD_RD, CMD_RDA, line_other, other_partial.t_last);
      tb_note($sformatf(
              "round %0d: %0d conflicts, other merge RD %0d, B of W %0d, AR of the forwarded read %0d, of the later read %0d, merge ACT %0d, merge RD %0d, AR of the third read %0d",
              round,
              conflicts,
              other_rd_cycle,
              partial.t_last,
              forwarded.t_addr,
              later.t_addr,
              act_cycle,
              rd_cycle,
              third.t_addr
              ));
      if (rd_cycle < 0) tb_fail($sformatf("round %0d: no merge read of line A", round));
      if (count_commands(
              port, CMD_RD, CMD_RDA, line_a, partial.t_last, forwarded.t_last
          ) != 1) begin
        tb_fail($sformatf("round %0d: the read of A was not served from W's entry", round));
      end
      if (act_cycle < later.t_addr) begin
        tb_fail($sformatf("round %0d: the merge read opened A's row before the later read", round));
      end
      if (rd_cycle - later.t_addr <= longint'(age_limit)) begin
        tb_fail(
            $sformatf(
            "round %0d: the later read was not past its age limit when the merge read issued", round
            ));
      end
      if (third.t_addr <= act_cycle)
        tb_fail($sformatf("round %0d: third read before the ACT", round));
      dfi_log_on = 0;
    end
  endtask

  // Random traffic on both ports with R and B always ready. Half the requests are writes and
  // 40% of those are partial. Every read must complete within the bound.
  task age_random(input string name, input int requests, input int banks, input int rows);
    int unsigned writes;
    int unsigned partials;
    make_pool(0, 300, banks, rows);
    make_pool(1, 300, banks, rows);
    preload(0);
    preload(1);
    wait_idle();
    writes   = 0;
    partials = 0;
    start_bound(name);
    for (int i = 0; i < requests; i++) begin
      int port;
      mc_id_t id;
      mc_addr_t line;
      cml_mc_txn t;
      port = $urandom_range(1);
      id   = mc_id_t'($urandom_range(7));
      line = pool_line(port);
      if ($urandom_range(1) == 0) begin
        t = read_txn(line, 1, MC_BURST_INCR, id);
        if ($urandom_range(3) == 0) t = random_shape(line, 0, id);
      end else begin
        writes++;
        if ($urandom_range(9) < 6) begin
          t = write_txn(line, 1, MC_BURST_INCR, id);
        end else begin
          partials++;
          t = random_shape(line, 1, id, 0);
        end
      end
      issue(port, t, 64);
    end
    tb_note($sformatf("%0d requests, %0d writes, %0d partial", requests, writes, partials));
    for (int port = 0; port < SUBCH; port++) begin
      foreach (pool[port][i]) issue(port, read_txn(pool[port][i], 1, MC_BURST_INCR, 9'h0F0), 64);
    end
    wait_idle();
    stop_bound($sformatf("%s_longest_read_wait", name));
  endtask

  task test_age_random();
    int unsigned limit;
    if (!$value$plusargs("age_limit=%d", limit)) limit = 32;
    age_limit = limit;
    bring_up();
    age_random($sformatf("age_random_%0d", limit), 6000, 16, 6);
  endtask

  task test_long_timing_random();
    timing = long_row_timing();
    bring_up();
    age_random("long_timing_random", 6000, 16, 6);
  endtask

  // Read R is taken on AR while the 30 host entries of the read queue are full during a drain.
  // Row conflicts in bank 0 keep the write queue above the low watermark, so the 30 older
  // reads to bank 12 are served only at their age limit, and R after them.
  task test_age_ar_hold();
    cml_mc_txn older[$];
    cml_mc_txn target;
    bit stop_writes;
    int row;
    int unsigned value;
    age_limit = 2048;
    if ($value$plusargs("age_limit=%d", value)) age_limit = value;
    bring_up();
    start_bound("age_ar_hold");

    stop_writes = 0;
    row = 0;
    for (int k = 0; k < 48; k++) begin
      push(0, write_txn(line_addr(0, 0, 100 + row, row % 128), 1, MC_BURST_INCR, 9'h0E0));
      row++;
    end
    fork
      begin
        while (!stop_writes) begin
          while (port_writes(0) >= 16) @(posedge clk);
          push(0, write_txn(line_addr(0, 0, 100 + row, row % 128), 1, MC_BURST_INCR, 9'h0E0));
          row++;
        end
      end
      begin
        repeat (200) @(posedge clk);
        for (int i = 0; i < 30; i++) begin
          cml_mc_txn t;
          t = read_txn(line_addr(0, 12, 300 + i, i), 1, MC_BURST_INCR, mc_id_t'(9'h040 + i));
          older.push_back(t);
          push(0, t);
        end
        target = read_txn(line_addr(0, 12, 400, 5), 1, MC_BURST_INCR, 9'h010);
        push(0, target);
        wait_done(target, 20000);
        stop_writes = 1;
      end
    join
    wait_idle();
    tb_note($sformatf(
            "age_ar_hold: AR of the first older read %0d, AR of R %0d, R waited %0d cycles",
            older[0].t_addr,
            target.t_addr,
            target.t_last - target.t_addr
            ));
    stop_bound("age_ar_hold_longest_read_wait");
  endtask
