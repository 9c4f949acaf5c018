// DDR5 subchannel behind a DFI interface at 1:4 for the controller's gate-level test.
module cml_mc_netlist_dram #(
    parameter real SKEW = 0.5,  // outputs change this long after the rising edge
    parameter int SUBCHANNEL = 0,
    parameter int LINES = 64,
    parameter int INIT_DELAY = 4,  // cycles from init start to init complete
    parameter int READ_LATENCY = 16,  // nCK from a read enable phase to its data phase

    // DDR5-3200 reset values of the timing registers, nCK
    parameter int T_RDDATA_EN = 26,
    parameter int T_PHY_WRLAT = 24,
    parameter int CWL = 24,
    parameter int T_RCD = 26,
    parameter int T_RP = 26,
    parameter int T_RAS = 52,
    parameter int T_RTP = 12,
    parameter int T_WR = 48,
    parameter int T_RFC = 472
) (
    input logic i_clk,
    input logic i_rst_n,

    input  logic           i_dfi_reset_n,
    input  logic [   55:0] i_dfi_address,  // phase p in bits [14p+13:14p]
    input  logic [    3:0] i_dfi_cs_n,
    input  logic [    3:0] i_dfi_wrdata_en,
    input  logic [  319:0] i_dfi_wrdata,  // phase p in bits [80p+79:80p]
    input  logic [    3:0] i_dfi_rddata_en,
    output logic [  319:0] o_dfi_rddata,
    output logic [    3:0] o_dfi_rddata_valid,
    input  logic           i_dfi_init_start,
    output logic           o_dfi_init_complete
);

  localparam int NEVER = -1_000_000;

  // STATE
  // A line is keyed {bank group, bank, row, column}, and a burst holds 16 beats of 40 bits.
  logic [ 27:0] line_key                                                 [LINES];
  logic [639:0] line_burst                                               [LINES];
  int           line_count;

  logic [ 31:0] bank_open;
  logic [ 15:0] open_row                                                 [   32];
  int           act_at                                                   [   32];
  int           closed_at                                                [   32];  // nCK of the last precharge
  int           refresh_at;

  // {key, first data phase}
  logic [ 59:0] write_queue                                              [    $];
  // {burst, first enable phase}
  logic [671:0] read_queue                                               [    $];
  // {data, due phase}
  logic [111:0] return_queue                                             [    $];
  int           write_phase;
  int           read_phase;
  logic [639:0] write_burst;

  int           cycle;
  int           init_wait;
  logic         second_clock;  // the next phase is the second clock of a command
  logic [ 13:0] first_word;
  int           first_at;
  logic [  3:0] first_kind;

  // Counts for the test
  int           error_count;
  int           act_count;
  int           read_count;
  int           write_count;  // bursts stored
  int           precharge_count;
  int           refresh_count;
  int           mode_count;  // MRW and MPC
  logic [ 31:0] written_banks;

  localparam logic [3:0] KIND_ACT = 4'd0;
  localparam logic [3:0] KIND_RD = 4'd1;
  localparam logic [3:0] KIND_WR = 4'd2;
  localparam logic [3:0] KIND_MRW = 4'd3;

  function automatic void fail(input string message);
    if (error_count < 20) $display("ERROR dram%0d cycle %0d: %s", SUBCHANNEL, cycle, message);
    error_count++;
  endfunction

  function automatic int find_line(input logic [27:0] key);
    find_line = -1;
    for (int i = 0; i < line_count; i++) begin
      if (line_key[i] == key) find_line = i;
    end
  endfunction

  // A location never written reads as zeros, which is a codeword.
  function automatic logic [639:0] stored_burst(input logic [27:0] key);
    int index;
    index = find_line(key);
    if (index < 0) return '0;
    return line_burst[index];
  endfunction

  function automatic logic stored(input logic [27:0] key);
    return find_line(key) >= 0;
  endfunction

  // CHIPKILL CODE
  // Multiplication in GF(2^8) over x^8 + x^4 + x^3 + x^2 + 1
  function automatic logic [7:0] gf_multiply(input logic [7:0] a, input logic [7:0] b);
    logic [7:0] product;
    logic [7:0] shifted;
    product = 8'h00;
    shifted = a;
    for (int i = 0; i < 8; i++) begin
      if (b[i]) product = product ^ shifted;
      shifted = shifted[7] ? ((shifted << 1) ^ 8'h1d) : (shifted << 1);
    end
    return product;
  endfunction

  // Symbol d of word w: low nibble in beat 2w, high nibble in beat 2w+1
  function automatic logic [7:0] symbol(input logic [639:0] burst, input int word,
                                        input int device);
    return {burst[40*(2*word+1)+4*device+:4], burst[40*(2*word)+4*device+:4]};
  endfunction

  // Data bytes of word w as the line holds them
  function automatic logic [63:0] stored_word(input logic [27:0] key, input int word);
    logic [639:0] burst;
    burst = stored_burst(key);
    for (int d = 0; d < 8; d++) stored_word[8*d+:8] = symbol(burst, word, d);
  endfunction

  // Both syndromes of every word are zero
  function automatic logic codewords_clean(input logic [639:0] burst);
    logic [7:0] s0;
    logic [7:0] s1;
    logic [7:0] power;
    codewords_clean = 1'b1;
    for (int w = 0; w < 8; w++) begin
      s0 = 8'h00;
      s1 = 8'h00;
      power = 8'h01;
      for (int d = 0; d < 10; d++) begin
        s0 = s0 ^ symbol(burst, w, d);
        s1 = s1 ^ gf_multiply(symbol(burst, w, d), power);
        power = gf_multiply(power, 8'h02);
      end
      if (s0 !== 8'h00 || s1 !== 8'h00) codewords_clean = 1'b0;
    end
  endfunction

  function automatic void store(input logic [27:0] key, input logic [639:0] burst);
    int index;
    index = find_line(key);
    if (index < 0) begin
      if (line_count == LINES) begin
        fail($sformatf("more than %0d lines written", LINES));
        return;
      end
      index = line_count;
      line_key[index] = key;
      line_count++;
    end
    line_burst[index] = burst;
  endfunction

  // COMMANDS
  function automatic void check_all_closed(input string name, input int at);
    if (bank_open != 0) fail($sformatf("%s with banks %h open", name, bank_open));
    for (int b = 0; b < 32; b++) begin
      if (at - closed_at[b] < T_RP) fail($sformatf("%s within tRP of bank %0d", name, b));
    end
  endfunction

  function automatic void close_bank(input int bank, input int at);
    if (bank_open[bank] && at - act_at[bank] < T_RAS)
      fail($sformatf("PRE of bank %0d %0d nCK after its ACT", bank, at - act_at[bank]));
    if (bank_open[bank]) closed_at[bank] = at;
    bank_open[bank] = 1'b0;
  endfunction

  function automatic void first_clock(input logic [13:0] ca, input int at);
    int bank;
    bank = {ca[10:8], ca[7:6]};
    if (!o_dfi_init_complete || i_dfi_reset_n !== 1'b1)
      fail("command before init complete or in DRAM reset");
    if (at - refresh_at < T_RFC) fail($sformatf("command %0d nCK after REFab", at - refresh_at));
    if (ca[1:0] == 2'b00) begin
      first_kind = KIND_ACT;
      second_clock = 1'b1;
    end else if (ca[4:0] == 5'b11101 || ca[4:0] == 5'b01101) begin
      first_kind = ca[4] ? KIND_RD : KIND_WR;
      second_clock = 1'b1;
      if (ca[5] !== 1'b1 || ca[13:11] !== 3'b000) fail($sformatf("column command CA %h", ca));
    end else if (ca[4:0] == 5'b00101) begin
      first_kind = KIND_MRW;
      second_clock = 1'b1;
      check_all_closed("MRW", at);
      mode_count++;
    end else if (ca[4:0] == 5'b11011 && ca[5] == 1'b0 && ca[13:11] == 3'b000) begin
      close_bank(bank, at);
      precharge_count++;
    end else if (ca == 14'h03cb) begin
      for (int b = 0; b < 32; b++) close_bank(b, at);
      precharge_count++;
    end else if (ca == 14'h03d3) begin
      check_all_closed("REFab", at);
      refresh_at = at;
      refresh_count++;
    end else if (ca[4:0] == 5'b01111 && ca[13] == 1'b1) begin
      check_all_closed("MPC", at);
      mode_count++;
    end else if (ca != 14'h3fff) begin
      fail($sformatf("command CA %h not expected in this test", ca));
    end
    first_word = ca;
    first_at = at;
  endfunction

  function automatic void second_clock_word(input logic [13:0] ca);
    int bank;
    logic [27:0] key;
    logic [15:0] row;
    logic [59:0] pending;
    bank = {first_word[10:8], first_word[7:6]};
    case (first_kind)
      KIND_ACT: begin
        row = {ca[11:0], first_word[5:2]};
        if (ca[13:12] !== 2'b00) fail($sformatf("ACT second clock CA %h", ca));
        if (bank_open[bank]) fail($sformatf("ACT to open bank %0d", bank));
        if (first_at - closed_at[bank] < T_RP)
          fail($sformatf("ACT of bank %0d %0d nCK after its precharge", bank,
                         first_at - closed_at[bank]));
        bank_open[bank] = 1'b1;
        open_row[bank] = row;
        act_at[bank] = first_at;
        act_count++;
      end
      KIND_RD, KIND_WR: begin
        if (ca[1:0] !== 2'b00 || ca[9] !== 1'b1 || ca[13:11] !== 3'b011)
          fail($sformatf("column command second clock CA %h", ca));
        if (!bank_open[bank]) fail($sformatf("column command to closed bank %0d", bank));
        else if (first_at - act_at[bank] < T_RCD)
          fail($sformatf("column command %0d nCK after ACT of bank %0d", first_at - act_at[bank],
                         bank));
        key = {5'(bank), open_row[bank], ca[8:2]};
        if (first_kind == KIND_RD) begin
          for (int i = 0; i < write_queue.size(); i++) begin
            pending = write_queue[i];
            if (pending[59:32] == key) fail("RD of a line whose write data is not in");
          end
          read_queue.push_back({stored_burst(key), 32'(first_at + T_RDDATA_EN)});
          read_count++;
        end else begin
          write_queue.push_back({key, 32'(first_at + T_PHY_WRLAT)});
          written_banks[bank] = 1'b1;
        end
        // Auto precharge at the later of the access rule and tRAS
        if (ca[10] == 1'b0 && bank_open[bank]) begin
          bank_open[bank] = 1'b0;
          if (first_kind == KIND_RD) closed_at[bank] = first_at + T_RTP;
          else closed_at[bank] = first_at + CWL + 8 + T_WR;
          if (closed_at[bank] < act_at[bank] + T_RAS) closed_at[bank] = act_at[bank] + T_RAS;
          precharge_count++;
        end
      end
      default: ;
    endcase
  endfunction

  // SAMPLE
  // The controller's outputs of cycle n are taken at its falling edge, and DRAM
  // clock 4n + p is phase p.
  always @(negedge i_clk) begin
    logic [ 13:0] ca;
    logic [671:0] read;
    logic [ 59:0] write;
    int           at;
    if (i_rst_n) begin
      for (int p = 0; p < 4; p++) begin
        at = 4 * cycle + p;
        ca = i_dfi_address[14*p+:14];

        // Command bus
        if (second_clock) begin
          if (i_dfi_cs_n[p] !== 1'b1) fail("chip select low on a second clock");
          second_clock = 1'b0;
          second_clock_word(ca);
        end else if (i_dfi_cs_n[p] === 1'b0) begin
          first_clock(ca, at);
        end else if (i_dfi_cs_n[p] !== 1'b1) begin
          fail($sformatf("chip select of phase %0d unknown", p));
        end else if (o_dfi_init_complete && ca !== 14'h3fff) begin
          fail($sformatf("phase %0d without a command has CA %h", p, ca));
        end

        // Write data
        if (i_dfi_wrdata_en[p] === 1'b1) begin
          if (write_queue.size() == 0) begin
            fail("write data phase without a WR");
          end else begin
            write = write_queue[0];
            if (at != int'(write[31:0]) + write_phase)
              fail($sformatf("write data phase at nCK %0d, expected %0d", at,
                             int'(write[31:0]) + write_phase));
            write_burst[80*write_phase+:80] = i_dfi_wrdata[80*p+:80];
            write_phase++;
            if (write_phase == 8) begin
              if (!codewords_clean(write_burst))
                fail($sformatf("burst of line %h is not made of clean codewords", write[59:32]));
              store(write[59:32], write_burst);
              void'(write_queue.pop_front());
              write_phase = 0;
              write_count++;
            end
          end
        end else if (i_dfi_wrdata_en[p] !== 1'b0) begin
          fail($sformatf("write enable of phase %0d unknown", p));
        end else if (write_queue.size() != 0) begin
          write = write_queue[0];
          if (at == int'(write[31:0]) + write_phase) fail("write data phase missing");
        end

        // Read enables
        if (i_dfi_rddata_en[p] === 1'b1) begin
          if (read_queue.size() == 0) begin
            fail("read enable phase without a RD");
          end else begin
            read = read_queue[0];
            if (at != int'(read[31:0]) + read_phase)
              fail($sformatf("read enable phase at nCK %0d, expected %0d", at,
                             int'(read[31:0]) + read_phase));
            return_queue.push_back({read[32+80*read_phase+:80], 32'(at + READ_LATENCY)});
            read_phase++;
            if (read_phase == 8) begin
              void'(read_queue.pop_front());
              read_phase = 0;
            end
          end
        end else if (i_dfi_rddata_en[p] !== 1'b0) begin
          fail($sformatf("read enable of phase %0d unknown", p));
        end else if (read_queue.size() != 0) begin
          read = read_queue[0];
          if (at == int'(read[31:0]) + read_phase) fail("read enable phase missing");
        end
      end
    end
  end

  // DRIVE
  always @(posedge i_clk) begin
    logic [111:0] data;
    #(SKEW);
    if (!i_rst_n) begin
      cycle = 0;
      init_wait = -1;
      o_dfi_init_complete = 1'b0;
      bank_open = '0;
      second_clock = 1'b0;
      write_phase = 0;
      read_phase = 0;
      refresh_at = NEVER;
      for (int b = 0; b < 32; b++) begin
        act_at[b] = NEVER;
        closed_at[b] = NEVER;
      end
      write_queue.delete();
      read_queue.delete();
      return_queue.delete();
      line_count = 0;
      written_banks = '0;
    end else begin
      cycle = cycle + 1;
      if (i_dfi_init_start === 1'b1 && init_wait < 0) init_wait = INIT_DELAY;
      if (init_wait > 0) init_wait--;
      if (init_wait == 0) o_dfi_init_complete = 1'b1;
    end

    // Data phases due in this cycle, in enable order
    o_dfi_rddata_valid = 4'b0000;
    o_dfi_rddata = '0;
    for (int p = 0; p < 4; p++) begin
      if (return_queue.size() != 0) begin
        data = return_queue[0];
        if (int'(data[31:0]) == 4 * cycle + p) begin
          o_dfi_rddata_valid[p] = 1'b1;
          o_dfi_rddata[80*p+:80] = data[111:32];
          void'(return_queue.pop_front());
        end
      end
    end
  end

  initial begin
    cycle = 0;
    init_wait = -1;
    line_count = 0;
    error_count = 0;
    act_count = 0;
    read_count = 0;
    write_count = 0;
    precharge_count = 0;
    refresh_count = 0;
    mode_count = 0;
    written_banks = '0;
    bank_open = '0;
    second_clock = 1'b0;
    write_phase = 0;
    read_phase = 0;
    refresh_at = NEVER;
    for (int b = 0; b < 32; b++) begin
      act_at[b] = NEVER;
      closed_at[b] = NEVER;
    end
    o_dfi_init_complete = 1'b0;
    o_dfi_rddata_valid = 4'b0000;
    o_dfi_rddata = '0;
  end

endmodule
