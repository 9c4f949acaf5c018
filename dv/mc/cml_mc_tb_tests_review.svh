  // REVIEW CASES
  localparam int HIT_BANK = 9;
  localparam int HIT_ROW = 333;
  localparam longint PHYUPD_ACK_BOUND = 261;  // Update grant, at the reset values
  localparam int QUEUED_READS = 28;

  bit hit_stream_on;

  // FORWARDED READS BEHIND ROW HITS

  // Row-hit reads of one row of a bank, one every two cycles with R always busy, so tRTP is
  // never met and the bank gets no PRE until a request past its age limit closes it.
  task hit_stream(input int bank, input int row);
    int count;
    count = 0;
    while (hit_stream_on) begin
      issue_read(0, read_txn(
                 line_addr(0, bank, row, count % 128), 1, MC_BURST_INCR, mc_id_t'(16 + count % 64)),
                 40);
      count++;
    end
  endtask

  // Partial writes to other rows of the stream's bank, each with a merge read, then a read of
  // ID 4 served from the last of them and a read of ID 4 to a fourth row behind it. Every merge
  // read competes with the row hits, and both reads must still meet the bound.
  task test_forward_merge_behind_hits();
    int unsigned limit;
    int partial_count;
    int rows[3];
    mc_addr_t partial_lines[$];
    mc_addr_t later_line;
    cml_mc_txn partials[$];
    cml_mc_txn forwarded;
    cml_mc_txn later;
    cml_mc_txn partial;
    int unsigned stream_beats;
    int unsigned pending;
    int merge_reads;
    string merge_cycles;

    if (!$value$plusargs("age_limit=%d", limit)) limit = 512;
    if (!$value$plusargs("partials=%d", partial_count)) partial_count = 2;
    if (partial_count < 1 || partial_count > 3) tb_fail("+partials must be 1 to 3");
    age_limit = limit;
    bring_up();
    rows = '{200, 300, 500};

    // Every line settled in DRAM, so each partial write reads its line
    for (int i = 0; i < 128; i++) push(0, write_txn(line_addr(0, HIT_BANK, HIT_ROW, i), 1));
    for (int k = 0; k < partial_count; k++) begin
      partial_lines.push_back(line_addr(0, HIT_BANK, rows[k], 5 + k));
      push(0, write_txn(partial_lines[k], 1));
    end
    later_line = line_addr(0, HIT_BANK, 400, 7);
    push(0, write_txn(later_line, 1));
    wait_idle();
    wait_writes_issued();
    dfi_log_on = 1;
    dfi_log[0].delete();
    start_bound($sformatf("AGE_LIMIT %0d, %0d partial writes", limit, partial_count));

    // Row hits saturate R
    hit_stream_on = 1;
    fork
      hit_stream(HIT_BANK, HIT_ROW);
    join_none
    while (u_axi0.r_beats < 200) @(posedge clk);

    // Partial writes, then the forwarded read and the later read
    for (int k = 0; k < partial_count; k++) begin
      partial = write_txn(partial_lines[k], 1, MC_BURST_INCR, mc_id_t'(9'h0E0 + k), STRB_WORDS);
      partial.wstrb[k%2] = '0;
      partials.push_back(partial);
      push(0, partial);
      wait_done(partial);
    end
    forwarded = read_txn(partial_lines[partial_count-1], 1, MC_BURST_INCR, 9'h004);
    push(0, forwarded);
    later = read_txn(later_line, 1, MC_BURST_INCR, 9'h004);
    push(0, later);
    while (!forwarded.addr_done) @(posedge clk);
    stream_beats = u_axi0.r_beats;
    wait_done(forwarded);
    stream_beats = u_axi0.r_beats - stream_beats;

    // The stream still ran when the forwarded read completed
    pending = port_reads(0);
    if (pending < 8) begin
      tb_fail($sformatf("%0d reads pending when the forwarded read completed", pending));
    end
    wait_done(later);
    hit_stream_on = 0;
    wait_idle();
    stop_bound($sformatf("forward_merge_behind_hits_%0d_%0d_longest_read_wait", limit, partial_count
               ));

    // Each partial write read its line once, and the forwarded read took no RD of its own
    merge_cycles = "";
    foreach (partials[k]) begin
      merge_reads =
          count_commands(0, CMD_RD, CMD_RDA, partial_lines[k], partials[k].t_addr, later.t_last);
      merge_cycles = {
        merge_cycles,
        $sformatf(" %0d", first_command(0, CMD_RD, CMD_RDA, partial_lines[k], partials[k].t_addr))
      };
      if (merge_reads != 1) begin
        tb_fail($sformatf(
                "%0d RD of partial write %0d's line, expected its merge read alone", merge_reads, k
                ));
      end
    end
    tb_note($sformatf(
            "merge RD at%s, forwarded read AR %0d waited %0d, later read waited %0d, %0d stream beats meanwhile",
            merge_cycles,
            forwarded.t_addr,
            forwarded.t_last - forwarded.t_addr,
            later.t_last - later.t_addr,
            stream_beats
            ));
  endtask

  // DRAM RESET WITH A BANK OPEN
  // Returns whether the last command to the bank since the given cycle opened it and no
  // precharge of any kind followed.
  function bit left_open(input int s, input int bank, input longint from);
    bit open;
    open = 0;
    foreach (dfi_log[s][i]) begin
      if (dfi_log[s][i].cycle < from) continue;
      if (dfi_log[s][i].cmd inside {CMD_PREAB, CMD_REFAB, CMD_RFMAB}) open = 0;
      if (dfi_log[s][i].bank != dbank_t'(bank)) continue;
      if (dfi_log[s][i].cmd == CMD_ACT) open = 1;
      if (dfi_log[s][i].cmd inside {CMD_PRE, CMD_RDA, CMD_WRA}) open = 0;
    end
    return open;
  endfunction

  function int count_reads(input int s, input cml_mc_txn reads[$], input longint from,
                           input longint to);
    int count;
    count = 0;
    foreach (reads[i]) count += count_commands(s, CMD_RD, CMD_RDA, reads[i].addr, from, to);
    return count;
  endfunction

  // After the DRAM reset, bring it up again and read one line per port.
  task restart_after_dram_reset();
    apb_write(REG_DFI_CTRL, 32'h3);
    poll(REG_STATUS, 32'h30, 32'h30, "DFI init complete after the DRAM reset");
    init_commands();
    enter_normal();
    for (int port = 0; port < SUBCH; port++) begin
      push(port, write_txn(line_addr(port, 9, 51, 3), 1));
      push(port, read_txn(line_addr(port, 9, 51, 3), 1));
      push(port, read_txn(line_addr(port, 9, 50, 2), 1));
    end
    wait_idle();
  endtask

  // A PHY update requested in init mode while DFI_CTRL holds the DRAM in reset, with a bank
  // left open by the last host read. The acknowledge bound of Update grant still applies.
  task test_phy_update_in_dram_reset();
    longint start;
    longint request;
    longint ack;
    adaptive_page = 0;
    bring_up();
    dfi_log_on = 1;
    start = cycle_count;
    push(0, read_txn(line_addr(0, 9, 50, 1), 1, MC_BURST_INCR, 9'h011));
    wait_idle();
    if (!left_open(0, 9, start)) tb_fail("the read did not leave bank 9 open");

    // Init mode, then the DRAM reset
    apb_write(REG_CTRL, ctrl_word(0));
    host_allowed = 0;
    poll(REG_STATUS, 32'h1, 32'h0, "init mode");
    dram_refresh_check(0);
    apb_write(REG_DFI_CTRL, 32'h2);
    repeat (4) @(posedge clk);
    if (dfi_reset_n[0] !== 1'b0) tb_fail("o_dfi_reset_n did not follow DFI_CTRL to 0");
    if (!left_open(0, 9, start)) tb_fail("bank 9 closed by a command before the DRAM reset");

    // PHY update
    u_dram0.start_phy_update(20);
    request = -1;
    ack = -1;
    start = cycle_count;
    while (u_dram0.phy_update_busy()) begin
      @(negedge clk);
      if (request < 0 && dfi_phyupd_req[0]) request = cycle_count;
      if (ack < 0 && dfi_phyupd_ack[0]) ack = cycle_count;
      if (dfi_reset_n[0] !== 1'b0) tb_fail("o_dfi_reset_n rose during the PHY update");
      if (request >= 0 && ack < 0 && cycle_count - request > PHYUPD_ACK_BOUND) begin
        tb_fail($sformatf(
                "no dfi_phyupd_ack %0d cycles after the request of cycle %0d with dfi_reset_n low",
                cycle_count - request,
                request
                ));
      end
      if (cycle_count - start > 2000) tb_fail("PHY update not finished after 2000 cycles");
    end
    if (request < 0 || ack < 0) tb_fail("the PHY update ended with no request or acknowledge");
    tb_note($sformatf(
            "dfi_phyupd_req at %0d, dfi_phyupd_ack at %0d, %0d cycles", request, ack, ack - request
            ));
    figure_max("phy_update_in_dram_reset_ack", real'(ack - request), "cycles",
               real'(PHYUPD_ACK_BOUND));
    restart_after_dram_reset();
  endtask

  // Reads still queued when software leaves normal mode and resets the DRAM. They must issue
  // with an ACT after the reset, complete with the right data and keep every DRAM rule.
  task test_reads_across_dram_reset();
    cml_mc_txn reads[$];
    longint start;
    longint raised;
    longint lowered;
    longint rd_cycle;
    int unsigned pending;
    int unsigned acts_before;
    int issued;
    int late;
    bit hold_r;
    longint last_rd;
    hold_r = $test$plusargs("hold_r");
    adaptive_page = 0;
    bring_up();

    // Distinct data in every line, so a burst given to the wrong read shows
    for (int i = 0; i <= QUEUED_READS; i++) push(0, write_txn(line_addr(0, 9, 50, i), 1));
    wait_idle();
    wait_writes_issued();
    dfi_log_on = 1;
    start = cycle_count;
    push(0, read_txn(line_addr(0, 9, 50, 0), 1, MC_BURST_INCR, 9'h011));
    wait_idle();
    if (!left_open(0, 9, start)) tb_fail("the first read did not leave bank 9 open");

    // Row hits, all accepted before normal mode ends
    if (hold_r) u_axi0.r_stall = 1;
    for (int i = 0; i < QUEUED_READS; i++) begin
      reads.push_back(read_txn(line_addr(0, 9, 50, 1 + i), 1, MC_BURST_INCR, 9'h011));
      push(0, reads[i]);
    end
    while (!reads[QUEUED_READS-1].addr_done) @(posedge clk);

    // With R held, the RDs stop once the read data buffer is full, and the DRAM reset then
    // finds reads queued with no burst in flight.
    if (hold_r) begin
      last_rd = cycle_count;
      while (cycle_count - last_rd < 32) begin
        @(posedge clk);
        if (count_reads(0, reads, cycle_count - 1, cycle_count) > 0) last_rd = cycle_count;
      end
      issued = count_reads(0, reads, start, cycle_count);
      tb_note($sformatf(
              "R held: %0d of %0d RD issued, the last at cycle %0d", issued, QUEUED_READS, last_rd
              ));
      if (issued >= QUEUED_READS) tb_fail("every RD issued with R held, no read left queued");
    end
    apb_write(REG_CTRL, ctrl_word(0));
    host_allowed = 0;
    poll(REG_STATUS, 32'h1, 32'h0, "init mode");
    dram_refresh_check(0);
    apb_write(REG_DFI_CTRL, 32'h2);
    lowered = cycle_count;
    while (dfi_reset_n[0] !== 1'b0) begin
      @(posedge clk);
      if (cycle_count - lowered > 100)
        tb_fail("o_dfi_reset_n still high 100 cycles after DFI_CTRL");
    end
    pending = port_reads(0);
    if (pending == 0) tb_fail("every read completed before the DRAM reset");
    tb_note($sformatf(
            "cycle %0d: dfi_reset_n low with %0d of %0d reads pending",
            cycle_count,
            pending,
            QUEUED_READS
            ));

    // DRAM reset, then the rest of the reads
    repeat (40) @(posedge clk);
    acts_before = cmd_count[0][CMD_ACT];
    raised = cycle_count;
    apb_write(REG_DFI_CTRL, 32'h3);
    u_axi0.r_stall = 0;
    while (port_reads(0) > 0 && cycle_count - raised < 4000) @(posedge clk);
    if (port_reads(0) > 0) begin
      foreach (reads[i]) begin
        if (!reads[i].checked) begin
          rd_cycle = first_command(0, CMD_RD, CMD_RDA, reads[i].addr, start);
          tb_note($sformatf(
                  "%s pending, its RD at cycle %0d, DFI_CTRL raised at %0d",
                  reads[i].describe(),
                  rd_cycle,
                  raised
                  ));
        end
      end
      issued = count_reads(0, reads, start, cycle_count);
      late   = count_reads(0, reads, lowered - 16, lowered + 2);
      tb_note($sformatf(
              "%0d RD of the queued reads on DFI, %0d of them from %0d cycles before DFI_CTRL cleared dfi_reset_n",
              issued,
              late,
              16
              ));
      tb_fail($sformatf("%0d reads pending 4000 cycles after the DRAM reset", port_reads(0)));
    end
    if (cmd_count[0][CMD_ACT] == acts_before)
      tb_fail("no ACT after the DRAM reset, so the reads found bank 9 open");
    if (first_act(0, 9, row_t'(50), raised) < 0) tb_fail("no ACT of bank 9 row 50 after the reset");
    restart_after_dram_reset();
  endtask
