  // BANK CLOSING AND DRAM RESET
  bit reset_watch_on;

  function longint nck_of(input dfi_event_t e);
    return 4 * e.cycle + longint'(e.phase);
  endfunction

  // First logged command of one kind from a cycle on, on one bank or on any with bank -1
  function int find_command(input int s, input dram_cmd_e cmd, input int bank, input longint from);
    foreach (dfi_log[s][i]) begin
      if (dfi_log[s][i].cycle >= from && dfi_log[s][i].cmd == cmd &&
          (bank < 0 || int'(dfi_log[s][i].bank) == bank))
        return i;
    end
    return -1;
  endfunction

  function int find_column(input int s, input int bank, input longint from);
    foreach (dfi_log[s][i]) begin
      if (dfi_log[s][i].cycle >= from && dfi_log[s][i].cmd inside {CMD_RD, CMD_RDA, CMD_WR, CMD_WRA}
          && int'(dfi_log[s][i].bank) == bank)
        return i;
    end
    return -1;
  endfunction

  // Precharge point of an RDA or WRA, from the DRAM timing rules
  function longint precharge_point(input longint act, input longint column, input bit write);
    longint point;
    if (write) point = column + longint'(timing.cwl) + longint'(BURST_NCK) + longint'(timing.t_wr);
    else point = column + longint'(timing.t_rtp);
    if (act + longint'(timing.t_ras) > point) point = act + longint'(timing.t_ras);
    return point;
  endfunction

  function int unsigned model_commands(input int s, input dram_cmd_e cmd);
    if (s == 0) return u_dram0.commands(cmd);
    return u_dram1.commands(cmd);
  endfunction

  // Waits on falling edges, where the monitor and the models have taken the whole cycle
  task wait_column(input int s, input int bank, input longint limit, output int index);
    longint start;
    start = cycle_count;
    index = find_column(s, bank, 0);
    while (index < 0) begin
      if (cycle_count - start > limit)
        tb_fail($sformatf("no column command to bank %0d of subchannel %0d", bank, s));
      @(negedge clk);
      index = find_column(s, bank, 0);
    end
  endtask

  // The first PREab after an ACT must wait for the precharge point of the bank's RDA or WRA
  task check_preab_after(input int s, input int act, input int column, input string what);
    int preab;
    longint act_nck;
    longint column_nck;
    longint preab_nck;
    longint point;
    act_nck = nck_of(dfi_log[s][act]);
    column_nck = nck_of(dfi_log[s][column]);
    point = precharge_point(act_nck, column_nck, dfi_log[s][column].cmd == CMD_WRA);
    preab = find_command(s, CMD_PREAB, -1, dfi_log[s][column].cycle);
    if (preab < 0) return;
    preab_nck = nck_of(dfi_log[s][preab]);
    if (preab_nck < point) begin
      tb_fail($sformatf(
              "%s: PREab at nCK %0d, bank %0d has ACT at nCK %0d and %s at nCK %0d, so it closes at nCK %0d",
              what,
              preab_nck,
              dfi_log[s][act].bank,
              act_nck,
              dfi_log[s][column].cmd.name(),
              column_nck,
              point
              ));
    end
  endtask

  // nCK of the next REFab of a subchannel
  task next_refab(input int s, output longint refab_nck);
    int unsigned refabs;
    longint start;
    refabs = cmd_count[s][CMD_REFAB];
    start  = cycle_count;
    while (cmd_count[s][CMD_REFAB] == refabs) begin
      if (cycle_count - start > longint'(timing.t_refi))
        tb_fail($sformatf("no REFab on subchannel %0d for four refresh intervals", s));
      @(negedge clk);
    end
    refab_nck = -1;
    foreach (dfi_log[s][i]) if (dfi_log[s][i].cmd == CMD_REFAB) refab_nck = nck_of(dfi_log[s][i]);
  endtask

  // Every PREab of the log against the banks whose RDA or WRA still waits for its precharge
  // point. Counts the early PREabs after RDA and after WRA, printing two of each, and the PREabs
  // whose refresh tick fell between the ACT of an RDA and its point, with 16 nCK kept clear on
  // both sides because the tick is taken from an idle REFab.
  task check_refresh_log(input int s, input longint tick_base, output int reached,
                         output int early_rda, output int early_wra);
    longint act[DBANKS];
    longint point[DBANKS];
    bit read[DBANKS];
    longint now;
    longint tick;
    bit hit;
    for (int b = 0; b < DBANKS; b++) begin
      act[b]   = -1;
      point[b] = -1;
      read[b]  = 0;
    end
    reached   = 0;
    early_rda = 0;
    early_wra = 0;
    foreach (dfi_log[s][i]) begin
      dbank_t bank;
      bank = dfi_log[s][i].bank;
      now  = nck_of(dfi_log[s][i]);
      case (dfi_log[s][i].cmd)
        CMD_ACT: act[bank] = now;
        CMD_RDA, CMD_WRA: begin
          read[bank]  = dfi_log[s][i].cmd == CMD_RDA;
          point[bank] = precharge_point(act[bank], now, !read[bank]);
        end
        CMD_PREAB: begin
          tick = tick_base + (now - tick_base) / longint'(timing.t_refi) * longint'(timing.t_refi);
          hit  = 0;
          for (int b = 0; b < DBANKS; b++) begin
            if (point[b] > now) begin
              if (read[b] ? early_rda < 2 : early_wra < 2)
                tb_note($sformatf(
                        "subchannel %0d: PREab at nCK %0d, bank %0d has ACT at nCK %0d and %s, so it closes at nCK %0d",
                        s,
                        now,
                        b,
                        act[b],
                        read[b] ? "RDA" : "WRA",
                        point[b]
                        ));
              if (read[b]) early_rda++;
              else early_wra++;
            end
            if (read[b] && act[b] + 16 <= tick && tick + 16 < point[b]) hit = 1;
          end
          if (hit) reached++;
        end
        default: ;
      endcase
    end
  endtask

  // A refresh issues its PREab only while a bank is open. Queued writes hold their rows open
  // while reads wait, so a 2:1 mix of reads and writes over every bank gives refresh PREabs
  // with some rows open and others just closed by RDA. The ticks are placed from an idle REFab
  // of each subchannel.
  task test_refresh_after_rda();
    longint tick_base[SUBCH];
    longint refab_nck;
    int reached[SUBCH];
    int early_rda[SUBCH];
    int early_wra[SUBCH];
    int unsigned taken;
    timing.t_refi = 16'd1000;
    timing.t_rfc  = 10'd120;
    bring_up();
    dfi_log_on = 1;
    for (int s = 0; s < SUBCH; s++) begin
      next_refab(s, tick_base[s]);
      next_refab(s, refab_nck);
      tb_note($sformatf("subchannel %0d: idle REFab at %0d, %0d", s, tick_base[s], refab_nck));
      if (refab_nck - tick_base[s] != longint'(timing.t_refi))
        tb_fail($sformatf("idle REFab %0d nCK apart", refab_nck - tick_base[s]));
      tick_base[s] = refab_nck;
    end
    make_pool(0, 256, 32, 8);
    make_pool(1, 256, 32, 8);
    for (int s = 0; s < SUBCH; s++) dfi_log[s].delete();
    for (int i = 0; i < 12000; i++) begin
      if ($urandom_range(2) == 0) issue(i % 2, write_txn(pool_line(i % 2), 1), 64);
      else issue(i % 2, read_txn(pool_line(i % 2), 1, MC_BURST_INCR, mc_id_t'($urandom())), 64);
    end
    wait_idle();
    for (int s = 0; s < SUBCH; s++) begin
      check_refresh_log(s, tick_base[s], reached[s], early_rda[s], early_wra[s]);
      tb_note($sformatf(
              "subchannel %0d: %0d PREab, %0d with a refresh tick inside an RDA's row cycle, %0d RDA",
              s,
              cmd_count[s][CMD_PREAB],
              reached[s],
              cmd_count[s][CMD_RDA]
              ));
    end
    for (int s = 0; s < SUBCH; s++) begin
      if (early_rda[s] + early_wra[s] > 0)
        tb_fail($sformatf(
                "subchannel %0d: %0d banks closed by RDA and %0d by WRA met a PREab before their precharge point",
                s,
                early_rda[s],
                early_wra[s]
                ));
      taken = model_commands(s, CMD_RDA);
      if (taken != cmd_count[s][CMD_RDA])
        tb_fail($sformatf(
                "subchannel %0d: the model took %0d RDA of %0d", s, taken, cmd_count[s][CMD_RDA]));
      if (reached[s] == 0)
        tb_fail($sformatf("subchannel %0d: no refresh tick fell inside an RDA's row cycle", s));
    end
  endtask

  // A software PREab loaded once the model has seen an RDA and before its precharge point.
  // tRAS is raised to 100 nCK so that the APB access fits in front of the precharge point.
  task test_sw_preab_after_rda();
    timing.t_ras = 100;
    timing.t_rc  = 126;
    bring_up();
    dfi_log_on = 1;
    for (int round = 0; round < 8; round++) begin
      int s;
      int bank;
      int act;
      int column;
      int unsigned rda_before;
      longint point;
      longint loaded;
      cml_mc_txn t;
      s = round % 2;
      bank = spread_bank(round + 5);
      dfi_log[s].delete();
      rda_before = model_commands(s, CMD_RDA);
      t = read_txn(line_addr(s, bank, 900 + round, 2 * round), 1, MC_BURST_INCR, 9'(round));
      push(s, t);
      wait_column(s, bank, 200, column);
      act = find_command(s, CMD_ACT, bank, 0);
      if (act < 0 || dfi_log[s][column].cmd != CMD_RDA || model_commands(s, CMD_RDA) == rda_before)
        tb_fail($sformatf("round %0d: the read was not closed by an RDA seen by the model", round));
      point = precharge_point(nck_of(dfi_log[s][act]), nck_of(dfi_log[s][column]), 0);

      apb_write(REG_SW_CMD, (32'(s) << 24) | (32'(SW_PREAB) << 16));
      loaded = cycle_count;
      if (4 * loaded >= point)
        tb_fail($sformatf(
                "round %0d: PREab loaded at nCK %0d, after the precharge point at nCK %0d",
                round,
                4 * loaded,
                point
                ));
      poll(REG_SW_STATUS, 32'(1) << s, 0, "software PREab");
      apb_expect(REG_IRQ_STATUS, 32'(1) << s, 32'(1) << s, "sw_done after a software PREab");
      apb_write(REG_IRQ_STATUS, 32'(1) << s);
      if (find_command(s, CMD_PREAB, -1, dfi_log[s][column].cycle) < 0)
        tb_fail($sformatf("round %0d: software PREab not seen on DFI", round));
      check_preab_after(s, act, column, $sformatf("round %0d", round));
      wait_done(t);
    end
  endtask

  // A PHY update requested once the model has seen a WRA, before the WRA's precharge point
  task test_phy_update_after_wra();
    dfi_log_on = 1;
    for (int round = 0; round < 8; round++) begin
      int s;
      int bank;
      int act;
      int column;
      int unsigned wra_before;
      longint point;
      longint column_nck;
      longint request;
      longint ack;
      longint start;
      s = round % 2;
      bank = spread_bank(round + 11);
      dfi_log[s].delete();
      wra_before = model_commands(s, CMD_WRA);
      push(s, write_txn(line_addr(s, bank, 1100 + round, 3 * round), 1));
      wait_column(s, bank, 4000, column);
      act = find_command(s, CMD_ACT, bank, 0);
      if (act < 0 || dfi_log[s][column].cmd != CMD_WRA || model_commands(s, CMD_WRA) == wra_before)
        tb_fail($sformatf("round %0d: the write was not closed by a WRA seen by the model", round));
      column_nck = nck_of(dfi_log[s][column]);
      point = precharge_point(nck_of(dfi_log[s][act]), column_nck, 1);

      if (s == 0) u_dram0.start_phy_update(20);
      else u_dram1.start_phy_update(20);
      request = -1;
      ack = -1;
      start = cycle_count;
      while ((s == 0) ? u_dram0.phy_update_busy() : u_dram1.phy_update_busy()) begin
        @(negedge clk);
        if (request < 0 && dfi_phyupd_req[s]) request = cycle_count;
        if (ack < 0 && dfi_phyupd_ack[s]) ack = cycle_count;
        if (cycle_count - start > 2000)
          tb_fail($sformatf("round %0d: PHY update not done after 2000 cycles", round));
      end
      tb_note($sformatf(
              "round %0d subchannel %0d: WRA nCK %0d closes at nCK %0d, request nCK %0d, acknowledge nCK %0d",
              round,
              s,
              column_nck,
              point,
              4 * request,
              4 * ack
              ));
      if (request < 0 || 4 * request >= point)
        tb_fail($sformatf("round %0d: PHY update not requested before the precharge point", round));
      if (ack < 0 || 4 * ack < point)
        tb_fail($sformatf(
                "round %0d: dfi_phyupd_ack at nCK %0d with bank %0d open until nCK %0d",
                round,
                4 * ack,
                bank,
                point
                ));
      wait_idle();
    end
  endtask

  task watch_reset_commands();
    while (reset_watch_on) begin
      @(negedge clk);
      for (int s = 0; s < SUBCH; s++) begin
        for (int p = 0; p < PHASES; p++) begin
          dram_cmd_e cmd;
          cmd = decode_first(dfi_address[s][p]);
          if (rst_n && !dfi_reset_n[s] && !dfi_cs_n[s][p])
            tb_fail($sformatf(
                    "%s in phase %0d on subchannel %0d with o_dfi_reset_n low", cmd.name(), p, s));
        end
      end
    end
  endtask

  // A software MRW written while DFI_CTRL holds the DRAM in reset waits for dfi_reset_n
  task test_sw_command_dram_reset();
    logic [31:0] data;
    logic [7:0] value;
    int unsigned mrw_before;
    int unsigned mrw_count;
    int mrw;
    longint reset_high;
    reset_controller();
    configure();
    dfi_init();
    dfi_log_on = 1;
    reset_watch_on = 1;
    fork
      watch_reset_commands();
    join_none

    apb_write(REG_DFI_CTRL, 32'h2);
    repeat (4) @(posedge clk);
    if (dfi_reset_n !== 2'b00) tb_fail("o_dfi_reset_n did not follow DFI_CTRL.dfi_reset_n to 0");
    apb_expect(REG_STATUS, 32'h30, 32'h30, "init_complete with the DRAM in reset");
    mrw_before = cmd_count[0][CMD_MRW];
    apb_write(REG_SW_CMD, (32'(SW_MRW) << 16) | (32'h21 << 8) | 32'h5A);
    for (int i = 0; i < 60; i++) begin
      apb_read(REG_SW_STATUS, data);
      if (!data[0]) tb_fail("SW_STATUS.busy of subchannel 0 cleared with dfi_reset_n low");
    end
    if (cmd_count[0][CMD_MRW] != mrw_before) tb_fail("MRW driven with dfi_reset_n low");

    apb_write(REG_DFI_CTRL, 32'h3);
    reset_high = cycle_count;
    poll(REG_SW_STATUS, 32'h1, 0, "software MRW after the DRAM reset");
    apb_expect(REG_IRQ_STATUS, 32'h1, 32'h1, "sw_done after the DRAM reset");
    apb_write(REG_IRQ_STATUS, 32'h1);
    mrw = find_command(0, CMD_MRW, -1, 0);
    mrw_count = cmd_count[0][CMD_MRW] - mrw_before;
    if (mrw_count != 1 || mrw < 0)
      tb_fail($sformatf("%0d MRW on subchannel 0, expected one", mrw_count));
    if (dfi_log[0][mrw].cycle < reset_high - 2)
      tb_fail($sformatf(
              "MRW at cycle %0d, DFI_CTRL raised dfi_reset_n at cycle %0d",
              dfi_log[0][mrw].cycle,
              reset_high
              ));
    value = u_dram0.mode_register(8'h21);
    if (value != 8'h5A) tb_fail($sformatf("MR33 of subchannel 0 holds %02h, written 5A", value));
    reset_watch_on = 0;

    // The rest of the bring-up and one write and read per port
    init_commands();
    enter_normal();
    for (int port = 0; port < SUBCH; port++) begin
      push(port, write_txn(line_addr(port, 9, 33, 5), 1));
      push(port, read_txn(line_addr(port, 9, 33, 5), 1));
    end
    wait_idle();
  endtask
