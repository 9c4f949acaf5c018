  // MERGE-READ ORDER BEHIND FORWARDED READS: ADVERSARIAL

  localparam int BREAK_BANK = 9;
  localparam int BREAK_ROW = 100;  // row of the first partial write, one row per write
  localparam int BREAK_DRAM_ROW = 300;  // rows of reads served from DRAM
  localparam int BREAK_LATE_ROW = 500;  // rows of writes that no read waits for
  localparam int BREAK_PIN_BANK = 22;
  localparam int BREAK_PIN_ROW = 400;

  cml_mc_txn break_writes[SUBCH][$];
  cml_mc_txn break_pin[SUBCH];

  task break_start(input string name);
    int unsigned value;
    age_limit = 16;
    if ($value$plusargs("age_limit=%d", value)) age_limit = value;
    if ($value$plusargs("drain_high=%d", value)) drain_high = value;
    if ($value$plusargs("drain_low=%d", value)) drain_low = value;
    bring_up();
    dfi_log_on = 1;
    for (int s = 0; s < SUBCH; s++) dfi_log[s].delete();
    start_bound(name);
  endtask

  function cml_mc_txn break_partial(input int port, input int bank, input int row);
    cml_mc_txn t;
    t = write_txn(line_addr(port, bank, row, row % 128), 0, MC_BURST_INCR, 9'h020);
    t.wstrb[0] = 32'h0000_FFFF;
    return t;
  endfunction

  function void break_conflicts(input int port, input int reads, input mc_id_t id);
    for (int k = 0; k < reads; k++) begin
      push(port, read_txn(
           line_addr(port, BREAK_PIN_BANK, BREAK_PIN_ROW + k, k), 1, MC_BURST_INCR, id + mc_id_t'(k)
           ));
    end
  endfunction

  // Row conflicts in another bank, then a partial write there. Its merge read takes the kept
  // entry of the read queue and waits behind them, so later merge reads are picked only once
  // the reads of the test are queued.
  task break_pin_kept(input int port, input int reads, input mc_id_t id);
    break_conflicts(port, reads, id);
    break_pin[port] = break_partial(port, BREAK_PIN_BANK, BREAK_PIN_ROW + 50);
    push(port, break_pin[port]);
  endtask

  // One-beat partial writes to rows of one bank, all answered before any read is sent
  task break_fill(input int port, input int count);
    break_writes[port].delete();
    for (int k = 0; k < count; k++) begin
      break_writes[port].push_back(break_partial(port, BREAK_BANK, BREAK_ROW + k));
      push(port, break_writes[port][k]);
    end
    if (break_pin[port] != null) wait_done(break_pin[port]);
    foreach (break_writes[port][k]) wait_done(break_writes[port][k]);
  endtask

  // Read of the line of partial write k, counted from 0
  function cml_mc_txn break_forward(input int port, input int k, input mc_id_t id);
    cml_mc_txn t;
    t = read_txn(break_writes[port][k].addr, 1, MC_BURST_INCR, id);
    push(port, t);
    return t;
  endfunction

  function void break_dram_reads(input int port, input int count, input mc_id_t id);
    for (int k = 0; k < count; k++) begin
      push(port, read_txn(
           line_addr(port, BREAK_BANK, BREAK_DRAM_ROW + k, k), 1, MC_BURST_INCR, id + mc_id_t'(k)));
    end
  endfunction

  // A read served from partial write k waited for that entry's merge read. Its line then has
  // exactly one RD from the write's B to the read's last beat, after the read's AR.
  function longint break_merge_rd(input int port, input int k, input cml_mc_txn read,
                                  input string what);
    cml_mc_txn write;
    longint rd;
    int count;
    write = break_writes[port][k];
    rd = first_command(port, CMD_RD, CMD_RDA, write.addr, write.t_last);
    count = count_commands(port, CMD_RD, CMD_RDA, write.addr, write.t_last, read.t_last);
    if (rd < read.t_addr || count != 1) begin
      tb_fail($sformatf(
              "%s not reached: %s has %0d RD of its line after the B of write %0d, the first at %0d, AR at %0d",
              what,
              read.describe(),
              count,
              k + 1,
              rd,
              read.t_addr
              ));
    end
    return rd;
  endfunction

  // Partial-write lines whose first RD after cycle from comes before cycle to
  function int break_lines_read(input int port, input longint from, input longint to);
    int count;
    longint rd;
    count = 0;
    foreach (break_writes[port][k]) begin
      rd = first_command(port, CMD_RD, CMD_RDA, break_writes[port][k].addr, from);
      if (rd >= 0 && rd < to) count++;
    end
    return count;
  endfunction

  function int break_bank_commands(input int port, input dram_cmd_e cmd_a, input dram_cmd_e cmd_b,
                                   input longint from, input longint to);
    int count;
    count = 0;
    foreach (dfi_log[port][i]) begin
      if (dfi_log[port][i].cycle >= from && dfi_log[port][i].cycle <= to &&
          dfi_log[port][i].bank == dbank_t'(BREAK_BANK) &&
          (dfi_log[port][i].cmd == cmd_a || dfi_log[port][i].cmd == cmd_b)) begin
        count++;
      end
    end
    return count;
  endfunction

  // R is the read of partial write k, and first is the first read served from a partial write
  task break_report(input int port, input string name, input int k, input cml_mc_txn read,
                    input cml_mc_txn first);
    longint rd;
    longint pin_rd;
    rd = break_merge_rd(port, k, read, name);
    if (break_pin[port] != null) begin
      pin_rd = first_command(port, CMD_RD, CMD_RDA, break_pin[port].addr, break_pin[port].t_last);
      tb_note($sformatf(
              "%s: first forwarded read AR %0d, merge RD of the write in bank %0d at %0d",
              name,
              first.t_addr,
              BREAK_PIN_BANK,
              pin_rd
              ));
      if (pin_rd < first.t_addr) begin
        tb_fail($sformatf(
                "%s not reached: the kept entry was free at the first forwarded read's AR", name));
      end
    end
    tb_note($sformatf(
            "%s: %s AR %0d, merge RD %0d, last beat %0d, %0d ACT and %0d WR in its bank, %0d partial-write lines read before its merge RD",
            name,
            read.describe(),
            read.t_addr,
            rd,
            read.t_last,
            break_bank_commands(
                port, CMD_ACT, CMD_ACT, read.t_addr, read.t_last
            ),
            break_bank_commands(
                port, CMD_WR, CMD_WRA, read.t_addr, read.t_last
            ),
            break_lines_read(
                port, read.t_addr, rd
            )
            ));
    figure_max($sformatf("%s_r_wait", name), real'(read.t_last - read.t_addr), "cycles",
               real'(bound_cycles));
  endtask

  // Eight reads of the youngest entries go ahead of read R, so each merge read after the first
  // is picked while the earliest waiting reader's own merge read is in flight. Reads of the
  // older entries follow R in a random order.
  task test_merge_break_chain();
    cml_mc_txn first[$];
    cml_mc_txn read;
    int older[$];
    break_start("merge_break_chain");
    break_pin_kept(0, 8, 9'h030);
    break_fill(0, 47);
    break_dram_reads(0, 8, 9'h040);
    for (int k = 39; k < 47; k++) first.push_back(break_forward(0, k, 9'h060 + mc_id_t'(k - 39)));
    read = read_txn(break_writes[0][38].addr | 46'h20, 1, MC_BURST_WRAP, 9'h010);
    push(0, read);
    for (int k = 0; k < 38; k++) older.push_back(k);
    older.shuffle();
    foreach (older[i]) void'(break_forward(0, older[i], 9'h080 + mc_id_t'(i)));
    wait_idle();

    foreach (first[i]) void'(break_merge_rd(0, 39 + i, first[i], "merge_break_chain"));
    break_report(0, "merge_break_chain", 38, read, first[0]);
    stop_bound("merge_break_chain_longest_read_wait");
  endtask

  // Read R is the first reader of the youngest entry. Every eighth read after it reads R's line
  // again, between reads of the older entries, and a full-line write of the line is offered
  // after the first of them. The entry must keep the place of its first reader.
  task test_merge_break_second_reader();
    cml_mc_txn again [$];
    cml_mc_txn read;
    cml_mc_txn write;
    cml_mc_txn after;
    break_start("merge_break_second_reader");
    break_pin_kept(0, 8, 9'h030);
    break_fill(0, 47);
    break_dram_reads(0, 12, 9'h040);
    read = read_txn(break_writes[0][46].addr | 46'h20, 0, MC_BURST_INCR, 9'h010);
    push(0, read);
    for (int k = 0; k < 46; k++) begin
      if (k % 8 == 4) again.push_back(break_forward(0, 46, 9'h011));
      void'(break_forward(0, k, 9'h080 + mc_id_t'(k)));
    end

    // Write of R's line behind its second reader
    while (!again[0].addr_done) @(posedge clk);
    write = write_txn(break_writes[0][46].addr, 1, MC_BURST_INCR, 9'h021);
    push(0, write);
    wait_done(write);
    after = read_txn(write.addr, 1, MC_BURST_INCR, 9'h012);
    push(0, after);
    wait_idle();

    tb_note($sformatf(
            "merge_break_second_reader: second read of R's line AR %0d, full-line write AW %0d, B %0d",
            again[0].t_addr,
            write.t_addr,
            write.t_last
            ));
    if (again[0].t_addr > read.t_last) begin
      tb_fail("merge_break_second_reader not reached: R completed before its line's second read");
    end
    break_report(0, "merge_break_second_reader", 46, read, read);
    stop_bound("merge_break_second_reader_longest_read_wait");
  endtask

  // Read R is the last of a chain of 19 reads of one ID. The chain starts with a DRAM read behind
  // row conflicts in R's bank, and each of the other 18 is served from its own young entry and
  // waits for the read before it. Reads of other IDs to the older entries follow.
  task test_merge_break_same_id();
    cml_mc_txn chain[$];
    cml_mc_txn head;
    break_start("merge_break_same_id");
    break_pin_kept(0, 4, 9'h030);
    break_fill(0, 47);
    break_dram_reads(0, 6, 9'h040);
    head = read_txn(line_addr(0, BREAK_BANK, BREAK_DRAM_ROW + 6, 6), 1, MC_BURST_INCR, 9'h010);
    push(0, head);
    for (int k = 29; k < 47; k++) chain.push_back(break_forward(0, k, 9'h010));
    for (int k = 0; k < 29; k++) void'(break_forward(0, k, 9'h080 + mc_id_t'(k)));
    wait_idle();

    tb_note($sformatf(
            "merge_break_same_id: head of the chain AR %0d, last beat %0d", head.t_addr, head.t_last
            ));
    foreach (chain[i]) void'(break_merge_rd(0, 29 + i, chain[i], "merge_break_same_id"));
    break_report(0, "merge_break_same_id", 46, chain[chain.size()-1], chain[0]);
    stop_bound("merge_break_same_id_longest_read_wait");
  endtask

  // More partial writes to R's bank wait at AW while read R and reads of the older entries wait,
  // so the write queue stays full and a drain is due for the whole test. The watermarks come
  // from the plusargs.
  task test_merge_break_drain();
    cml_mc_txn late[$];
    cml_mc_txn read;
    int waiting;
    break_start("merge_break_drain");
    tb_note($sformatf("merge_break_drain: DRAIN high %0d low %0d", drain_high, drain_low));
    break_pin_kept(0, 8, 9'h030);
    break_fill(0, 47);
    for (int k = 0; k < 64; k++) begin
      late.push_back(break_partial(0, BREAK_BANK, BREAK_LATE_ROW + k));
      push(0, late[k]);
    end
    break_dram_reads(0, 12, 9'h040);
    read = break_forward(0, 46, 9'h010);
    for (int k = 0; k < 46; k++) void'(break_forward(0, k, 9'h080 + mc_id_t'(k)));
    wait_idle();

    waiting = 0;
    foreach (late[k]) if (late[k].t_addr > read.t_addr) waiting++;
    tb_note($sformatf(
            "merge_break_drain: %0d of %0d later writes still waited at AW at R's AR",
            waiting,
            late.size()
            ));
    if (waiting == 0) begin
      tb_fail("merge_break_drain not reached: the write queue was not full at R's AR");
    end
    break_report(0, "merge_break_drain", 46, read, read);
    stop_bound("merge_break_drain_longest_read_wait");
  endtask

  // Read R reads the youngest of 47 partial writes in one bank and reads of the older ones follow
  // it, on both subchannels at once and at long row timings.
  task test_merge_break_both_ports();
    cml_mc_txn read[SUBCH];
    timing.t_rcd = 8'd40;
    timing.t_rp  = 8'd60;
    timing.t_ras = 8'd190;
    timing.t_rc  = 8'd250;
    break_start("merge_break_both_ports");
    for (int port = 0; port < SUBCH; port++) begin
      break_pin_kept(port, 20, 9'h030);
      break_writes[port].delete();
      for (int k = 0; k < 47; k++) begin
        break_writes[port].push_back(break_partial(port, BREAK_BANK, BREAK_ROW + k));
        push(port, break_writes[port][k]);
      end
    end
    for (int port = 0; port < SUBCH; port++) begin
      wait_done(break_pin[port]);
      foreach (break_writes[port][k]) wait_done(break_writes[port][k]);
    end
    for (int port = 0; port < SUBCH; port++) begin
      read[port] = break_forward(port, 46, 9'h010);
      for (int k = 0; k < 46; k++) void'(break_forward(port, k, 9'h080 + mc_id_t'(k)));
    end
    wait_idle();

    for (int port = 0; port < SUBCH; port++) begin
      break_report(port, $sformatf("merge_break_both_ports_port%0d", port), 46, read[port],
                   read[port]);
    end
    stop_bound("merge_break_both_ports_longest_read_wait");
  endtask

  // REFab commands in the DFI log before a cycle
  function int break_refreshes(input int port, input longint to);
    int count;
    count = 0;
    foreach (dfi_log[port][i]) begin
      if (dfi_log[port][i].cycle < to && dfi_log[port][i].cmd == CMD_REFAB) count++;
    end
    return count;
  endfunction

  // Long row timings with the fine-granularity refresh interval of a hot part (tREFI 1560 nCK,
  // tRFC 256 nCK). A stream of row hits in another bank keeps the postponed refreshes at their
  // limit, so one is due at every tREFI of the wait of read R. R is served from a partial write
  // and comes once the read queue is full of row conflicts in its bank.
  task test_merge_break_refresh();
    cml_mc_txn read;
    longint owed;
    bit streaming;
    timing.t_rcd  = 8'd40;
    timing.t_rp   = 8'd60;
    timing.t_ras  = 8'd190;
    timing.t_rc   = 8'd250;
    timing.t_refi = 16'd1560;
    timing.t_rfc  = 10'd256;
    break_start("merge_break_refresh");
    streaming = 1;
    fork
      begin
        int i;
        i = 0;
        while (streaming) begin
          issue_read(0, read_txn(
                     line_addr(0, BREAK_PIN_BANK, BREAK_PIN_ROW, i % 128), 1, MC_BURST_INCR, 9'h030
                     ), 8);
          i++;
        end
      end
      begin
        while (4 * (cycle_count - normal_cycle) < 6 * longint'(timing.t_refi)) @(posedge clk);
        break_fill(0, 39);
        break_dram_reads(0, 29, 9'h040);
        read = break_forward(0, 38, 9'h010);
        for (int k = 0; k < 24; k++) void'(break_forward(0, k, 9'h080 + mc_id_t'(k)));
        while (!read.addr_done) @(posedge clk);
        streaming = 0;
      end
    join
    wait_idle();

    owed = 4 * (read.t_addr - normal_cycle) / longint'(timing.t_refi) -
        longint'(break_refreshes(0, read.t_addr));
    tb_note($sformatf(
            "merge_break_refresh: %0d REFab owed at R's AR by the DFI log, %0d REFab while R waited",
            owed,
            break_refreshes(
                0, read.t_last
            ) - break_refreshes(
                0, read.t_addr
            )
            ));
    if (owed < 3)
      tb_fail($sformatf("merge_break_refresh not reached: %0d REFab owed at R's AR", owed));
    break_report(0, "merge_break_refresh", 38, read, read);
    stop_bound("merge_break_refresh_longest_read_wait");
  endtask

  task run_merge_break(input string name, output bit handled);
    handled = 1'b1;
    case (name)
      "merge_break_chain": test_merge_break_chain();
      "merge_break_second_reader": test_merge_break_second_reader();
      "merge_break_same_id": test_merge_break_same_id();
      "merge_break_drain": test_merge_break_drain();
      "merge_break_both_ports": test_merge_break_both_ports();
      "merge_break_refresh": test_merge_break_refresh();
      default: handled = 1'b0;
    endcase
  endtask
