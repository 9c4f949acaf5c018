// AXI4 slave of one subchannel: request intake, address map and read return.
module cml_mc_host
  import cml_mc_pkg::*;
#(
    parameter int unsigned SUBCH_ID = 0
) (
    input logic    i_clk,
    input logic    i_rst_n,
    input mc_cfg_t i_cfg,

    // AXI4 SLAVE
    input  logic                   i_s_awvalid,
    output logic                   o_s_awready,
    input  mc_id_t                 i_s_awid,
    input  logic   [MC_ADDR_W-1:0] i_s_awaddr,
    input  logic   [ MC_LEN_W-1:0] i_s_awlen,
    input  logic   [          2:0] i_s_awsize,
    input  logic   [          1:0] i_s_awburst,

    input  logic                        i_s_wvalid,
    output logic                        o_s_wready,
    input  logic        [MC_DATA_W-1:0] i_s_wdata,
    input  logic        [MC_STRB_W-1:0] i_s_wstrb,
    input  logic                        i_s_wlast,
    input  beat_flags_t                 i_s_wuser,

    output logic         o_s_bvalid,
    input  logic         i_s_bready,
    output mc_id_t       o_s_bid,
    output logic   [1:0] o_s_bresp,

    input  logic                   i_s_arvalid,
    output logic                   o_s_arready,
    input  mc_id_t                 i_s_arid,
    input  logic   [MC_ADDR_W-1:0] i_s_araddr,
    input  logic   [ MC_LEN_W-1:0] i_s_arlen,
    input  logic   [          2:0] i_s_arsize,
    input  logic   [          1:0] i_s_arburst,

    output logic                        o_s_rvalid,
    input  logic                        i_s_rready,
    output mc_id_t                      o_s_rid,
    output logic        [MC_DATA_W-1:0] o_s_rdata,
    output logic        [          1:0] o_s_rresp,
    output logic                        o_s_rlast,
    output beat_flags_t                 o_s_ruser,

    // READ QUEUE AND FORWARD LOOK-UP
    output logic     o_rd_push,       // also the write queue look-up of o_rd_req.addr
    output rd_req_t  o_rd_req,
    output logic     o_rd_fwd,
    output wrq_idx_t o_rd_fwd_entry,
    input  logic     i_host_space,    // at least one free host entry
    input  logic     i_host_space2,   // at least two free host entries
    input  logic     i_lookup_hit,    // combinational answer to the look-up
    input  wrq_idx_t i_lookup_entry,

    // WRITE QUEUE
    output logic    o_wr_valid,
    output wr_req_t o_wr_req,
    input  logic    i_wr_ready,

    // READ RETURN BUFFER
    input  logic       i_ret_alloc_valid,
    input  ret_alloc_t i_ret_alloc,
    input  logic       i_rd_beat_valid,
    input  rd_beat_t   i_rd_beat,
    input  logic       i_copy_valid,
    input  ret_write_t i_copy,
    output logic       o_copy_ready,
    output logic       o_ret_free
);

  localparam int unsigned AW_DEPTH = 4;
  localparam int unsigned AW_PTR_W = $clog2(AW_DEPTH);
  localparam int unsigned B_DEPTH = 4;
  localparam int unsigned B_PTR_W = $clog2(B_DEPTH);
  localparam int unsigned SLOTS = 2;  // write gather buffers
  localparam int unsigned BYTES_PER_WORD = MC_WORD_W / 8;
  localparam int unsigned RET_WORD_W = MC_DATA_W + MC_WORDS_PER_BEAT;  // data and poison
  localparam int unsigned RQ_DEPTH = 2;  // R output queue

  // ADDRESS MAP AND CHECKS
  typedef struct packed {
    dram_addr_t addr;
    mc_burst_t  burst;
    logic [1:0] resp;
  } mapped_t;

  function automatic mapped_t map_request(
      input map_mask_t [MAP_BITS-1:0] map_mask,
      input logic [MAP_PICKS-1:0][MAP_PICK_W-1:0] map_pick, input logic [CHANNEL_W-1:0] channel,
      input logic [MC_ADDR_W-1:0] pa, input logic [MC_LEN_W-1:0] len, input logic [2:0] size,
      input logic [1:0] burst);
    mapped_t                  result;
    logic    [  MAP_BITS-1:0] bank_id;
    logic    [MAP_MASK_W-1:0] hashed;
    logic    [MAP_LINE_W-1:0] line;
    logic    [ MAP_PICKS-1:0] row_col;
    logic                     top_error;
    logic                     decode_error;
    logic                     shape_ok;

    hashed = pa[6+:MAP_MASK_W];
    for (int unsigned b = 0; b < MAP_BITS; b++) bank_id[b] = ^(hashed & map_mask[b]);

    line = pa[6+:MAP_LINE_W];
    for (int unsigned j = 0; j < MAP_PICKS; j++) row_col[j] = line[map_pick[j]];

    top_error = pa[MAP_TOP_MSB:MAP_TOP_LSB] != '0;
    decode_error = (bank_id[7:6] != channel) || (bank_id[5] != 1'(SUBCH_ID));
    shape_ok = (size == MC_SIZE_32B) && (burst == MC_BURST_INCR || burst == MC_BURST_WRAP) &&
        (len <= MC_LEN_W'(1)) &&
        !(burst == MC_BURST_WRAP && (len != MC_LEN_W'(1) || pa[4:0] != '0)) &&
        !(burst == MC_BURST_INCR && len == MC_LEN_W'(1) && pa[5]);

    result.addr.bank = bank_id[DBANK_W-1:0];
    result.addr.col = row_col[COL_W-1:0];
    result.addr.row = row_col[MAP_PICKS-1:COL_W];
    result.burst.first_beat = pa[5];
    result.burst.two_beats = len == MC_LEN_W'(1);
    if (top_error) result.resp = MC_RESP_SLVERR;
    else if (decode_error) result.resp = MC_RESP_DECERR;
    else if (!shape_ok) result.resp = MC_RESP_SLVERR;
    else result.resp = MC_RESP_OKAY;
    return result;
  endfunction

  // READ REQUESTS

  mapped_t ar_mapped;
  logic    ar_fire;
  logic    ar_valid_r;
  rd_req_t ar_req_r;
  logic    rd_push;

  assign ar_mapped = map_request(
      i_cfg.map_mask, i_cfg.map_pick, i_cfg.channel, i_s_araddr, i_s_arlen, i_s_arsize, i_s_arburst
  );
  assign rd_push = ar_valid_r && i_host_space;

  // A read is taken only when a host entry is sure to be free for it in the next cycle, after
  // this cycle's push. It then never waits here, and its age in the read queue starts one
  // cycle after its AR handshake.
  assign o_s_arready = i_rst_n && i_cfg.normal_mode && (ar_valid_r ? i_host_space2 : i_host_space);
  assign ar_fire = i_s_arvalid && o_s_arready;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) ar_valid_r <= 1'b0;
    else if (ar_fire) ar_valid_r <= 1'b1;
    else if (rd_push) ar_valid_r <= 1'b0;
  end

  always_ff @(posedge i_clk) begin
    if (ar_fire) begin
      ar_req_r <= '{
          addr: ar_mapped.addr,
          id: i_s_arid,
          burst: ar_mapped.burst,
          resp: ar_mapped.resp,
          len: i_s_arlen
      };
    end
  end

  assign o_rd_push      = rd_push;
  assign o_rd_req       = ar_req_r;
  assign o_rd_fwd       = rd_push && (ar_req_r.resp == MC_RESP_OKAY) && i_lookup_hit;
  assign o_rd_fwd_entry = i_lookup_entry;

  // WRITE ADDRESSES

  typedef struct packed {
    dram_addr_t addr;
    mc_id_t     id;
    mc_burst_t  burst;
    logic [1:0] resp;
  } aw_entry_t;

  mapped_t                  aw_mapped;
  aw_entry_t [AW_DEPTH-1:0] aw_queue_r;
  logic      [AW_PTR_W-1:0] aw_head_r;
  logic      [AW_PTR_W-1:0] aw_tail_r;
  logic      [  AW_PTR_W:0] aw_count_r;
  logic                     aw_fire;
  logic                     aw_pop;
  aw_entry_t                aw_head;
  logic                     aw_head_valid;

  assign aw_mapped = map_request(
      i_cfg.map_mask, i_cfg.map_pick, i_cfg.channel, i_s_awaddr, i_s_awlen, i_s_awsize, i_s_awburst
  );
  assign o_s_awready = i_rst_n && i_cfg.normal_mode && (aw_count_r != (AW_PTR_W + 1)'(AW_DEPTH));
  assign aw_fire = i_s_awvalid && o_s_awready;
  assign aw_head = aw_queue_r[aw_head_r];
  assign aw_head_valid = aw_count_r != '0;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      aw_head_r  <= '0;
      aw_tail_r  <= '0;
      aw_count_r <= '0;
    end else begin
      if (aw_fire) aw_tail_r <= aw_tail_r + 1'b1;
      if (aw_pop) aw_head_r <= aw_head_r + 1'b1;
      aw_count_r <= aw_count_r + (AW_PTR_W + 1)'(aw_fire) - (AW_PTR_W + 1)'(aw_pop);
    end
  end

  always_ff @(posedge i_clk) begin
    if (aw_fire) begin
      aw_queue_r[aw_tail_r] <= '{
          addr: aw_mapped.addr,
          id: i_s_awid,
          burst: aw_mapped.burst,
          resp: aw_mapped.resp
      };
    end
  end

  // WRITE DATA GATHER

  // Each slot holds the beats of one write in burst order. W beats fill one slot while the
  // other waits for the write queue, so a line is taken every two cycles.
  logic [SLOTS-1:0][MC_BEATS-1:0][MC_DATA_W-1:0] slot_data_r;
  logic [SLOTS-1:0][MC_BEATS-1:0][MC_STRB_W-1:0] slot_strb_r;
  beat_flags_t [SLOTS-1:0][MC_BEATS-1:0] slot_user_r;
  logic [SLOTS-1:0][1:0] slot_count_r;  // beats held, 0 to 2
  logic [SLOTS-1:0] slot_last_r;  // WLAST taken
  logic fill_r;
  logic drain_r;
  logic w_fire;
  logic w_discard;
  logic slot_full;
  logic [1:0] complete_slots;
  logic w_expected;
  logic retire;
  logic retire_error;
  logic b_space;

  assign slot_full = slot_last_r[fill_r] || (slot_count_r[fill_r] == 2'd2);
  assign complete_slots = 2'(slot_last_r[0]) + 2'(slot_last_r[1]);
  // An accepted AW whose beats have not all come keeps W open in init mode
  assign w_expected = aw_count_r > (AW_PTR_W + 1)'(complete_slots);
  assign o_s_wready = i_rst_n && !slot_full && (i_cfg.normal_mode || w_expected);
  assign w_fire = i_s_wvalid && o_s_wready;

  // The beats of an error write are dropped as they come. Only its WLAST is kept.
  assign w_discard = aw_head_valid && (aw_head.resp != MC_RESP_OKAY) && (fill_r == drain_r);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      slot_count_r <= '0;
      slot_last_r  <= '0;
      fill_r       <= 1'b0;
      drain_r      <= 1'b0;
    end else begin
      if (retire) begin
        slot_count_r[drain_r] <= '0;
        slot_last_r[drain_r]  <= 1'b0;
        drain_r               <= !drain_r;
      end

      if (w_discard && !slot_last_r[fill_r]) slot_count_r[fill_r] <= '0;

      if (w_fire) begin
        if (!w_discard) slot_count_r[fill_r] <= slot_count_r[fill_r] + 1'b1;
        if (i_s_wlast) begin
          slot_last_r[fill_r] <= 1'b1;
          fill_r              <= !fill_r;
        end
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (w_fire && !w_discard) begin
      slot_data_r[fill_r][slot_count_r[fill_r][0]] <= i_s_wdata;
      slot_strb_r[fill_r][slot_count_r[fill_r][0]] <= i_s_wstrb;
      slot_user_r[fill_r][slot_count_r[fill_r][0]] <= i_s_wuser;
    end
  end

  // WHOLE-LINE REQUEST
  // Burst beat k lands in line half k XOR PA[5]. A half that no beat covers has no strobes.
  always_comb begin
    o_wr_req.addr = aw_head.addr;
    for (int unsigned half = 0; half < MC_BEATS; half++) begin
      logic beat;
      logic covered;
      beat = 1'(half) ^ aw_head.burst.first_beat;
      covered = (beat == 1'b0) || aw_head.burst.two_beats;
      o_wr_req.data[half*MC_DATA_W+:MC_DATA_W] = covered ? slot_data_r[drain_r][beat] : '0;
      o_wr_req.strb[half*MC_STRB_W+:MC_STRB_W] = covered ? slot_strb_r[drain_r][beat] : '0;
      for (int unsigned w = 0; w < MC_WORDS_PER_BEAT; w++) begin
        o_wr_req.poison[half*MC_WORDS_PER_BEAT+w] = covered &&
            slot_user_r[drain_r][beat][w] &&
            (slot_strb_r[drain_r][beat][w*BYTES_PER_WORD+:BYTES_PER_WORD] != '0);
      end
    end
  end

  assign o_wr_valid = aw_head_valid && (aw_head.resp == MC_RESP_OKAY) && slot_last_r[drain_r] &&
      b_space;
  assign retire_error = aw_head_valid && (aw_head.resp != MC_RESP_OKAY) && slot_last_r[drain_r] &&
      b_space;
  assign retire = (o_wr_valid && i_wr_ready) || retire_error;
  assign aw_pop = retire;

  // WRITE RESPONSES

  typedef struct packed {
    mc_id_t     id;
    logic [1:0] resp;
  } b_entry_t;

  b_entry_t [B_DEPTH-1:0] b_queue_r;
  logic     [B_PTR_W-1:0] b_head_r;
  logic     [B_PTR_W-1:0] b_tail_r;
  logic     [  B_PTR_W:0] b_count_r;
  logic                   b_fire;

  assign b_space = b_count_r != (B_PTR_W + 1)'(B_DEPTH);
  assign b_fire  = o_s_bvalid && i_s_bready;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      b_head_r  <= '0;
      b_tail_r  <= '0;
      b_count_r <= '0;
    end else begin
      if (retire) b_tail_r <= b_tail_r + 1'b1;
      if (b_fire) b_head_r <= b_head_r + 1'b1;
      b_count_r <= b_count_r + (B_PTR_W + 1)'(retire) - (B_PTR_W + 1)'(b_fire);
    end
  end

  always_ff @(posedge i_clk) begin
    if (retire) b_queue_r[b_tail_r] <= '{id: aw_head.id, resp: aw_head.resp};
  end

  assign o_s_bvalid = b_count_r != '0;
  assign o_s_bid    = b_queue_r[b_head_r].id;
  assign o_s_bresp  = b_queue_r[b_head_r].resp;

  // READ RETURN BUFFER

  // LINE HEADERS
  typedef struct packed {
    mc_id_t              id;
    mc_burst_t           burst;
    logic [1:0]          resp;
    logic [MC_LEN_W-1:0] len;
    logic                no_data;
  } ret_header_t;

  ret_header_t [RET_LINES-1:0]               header_r;
  logic        [RET_LINES-1:0]               line_valid_r;
  logic        [RET_LINES-1:0][MC_BEATS-1:0] present_r;  // beat written to its RAM
  ret_idx_t                                  alloc_ptr_r;
  ret_idx_t                                  issue_ptr_r;
  ret_idx_t                                  free_ptr_r;
  logic        [ MC_LEN_W-1:0]               issue_beat_r;  // beats of the issue line sent on

  always_ff @(posedge i_clk) begin
    if (i_ret_alloc_valid) begin
      header_r[i_ret_alloc.slot] <= '{
          id: i_ret_alloc.id,
          burst: i_ret_alloc.burst,
          resp: i_ret_alloc.resp,
          len: i_ret_alloc.len,
          no_data: i_ret_alloc.no_data
      };
    end
  end

  // RAM PORTS
  // One single-port RAM per line half. A DRAM beat always writes, an R read comes next and a
  // copy from the write queue takes what is left.
  logic                                    host_beat;
  logic     [MC_BEATS-1:0]                 ram_en;
  logic     [MC_BEATS-1:0]                 ram_we;
  ret_idx_t [MC_BEATS-1:0]                 ram_addr;
  logic     [MC_BEATS-1:0][RET_WORD_W-1:0] ram_wdata;
  logic     [MC_BEATS-1:0][RET_WORD_W-1:0] ram_rdata;
  logic     [MC_BEATS-1:0]                 beat_write;
  logic     [MC_BEATS-1:0]                 read_half;
  logic                                    copy_fire;

  assign host_beat = i_rd_beat_valid && (i_rd_beat.tag.kind == RD_HOST);

  for (genvar h = 0; h < MC_BEATS; h++) begin : g_half
    assign beat_write[h] = host_beat && (i_rd_beat.beat == 1'(h));

    always_comb begin
      ram_en[h]    = 1'b0;
      ram_we[h]    = 1'b0;
      ram_addr[h]  = i_rd_beat.tag.index[RET_W-1:0];
      ram_wdata[h] = {i_rd_beat.poison, i_rd_beat.data};
      if (beat_write[h]) begin
        ram_en[h] = 1'b1;
        ram_we[h] = 1'b1;
      end else if (read_half[h]) begin
        ram_en[h]   = 1'b1;
        ram_addr[h] = issue_ptr_r;
      end else if (copy_fire && i_copy.beat == 1'(h)) begin
        ram_en[h]    = 1'b1;
        ram_we[h]    = 1'b1;
        ram_addr[h]  = i_copy.slot;
        ram_wdata[h] = {i_copy.poison, i_copy.data};
      end
      ram_en[h] = ram_en[h] && i_rst_n;
    end

    cml_sram_1p #(
        .DEPTH       (RET_LINES),
        .WIDTH       (RET_WORD_W),
        .READ_LATENCY(1)
    ) u_ram (
        .i_clk  (i_clk),
        .i_en   (ram_en[h]),
        .i_we   (ram_we[h]),
        .i_addr (ram_addr[h]),
        .i_wdata(ram_wdata[h]),
        .o_rdata(ram_rdata[h])
    );
  end

  assign o_copy_ready = i_rst_n && !beat_write[i_copy.beat] && !read_half[i_copy.beat];
  assign copy_fire = i_copy_valid && o_copy_ready;

  // RECENT DRAM BEATS
  // The last DRAM beat of each half is also kept in flops. A WRAP line from beat 1 sends its
  // beat 0 after the next line's beat 0 has started to arrive, and a RAM read would then collide
  // with the DRAM write of that half. Served from these flops, R keeps pace with the decoder.
  logic     [MC_BEATS-1:0]                 recent_valid_r;
  ret_idx_t [MC_BEATS-1:0]                 recent_line_r;
  logic     [MC_BEATS-1:0][RET_WORD_W-1:0] recent_word_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      recent_valid_r <= '0;
    end else begin
      for (int unsigned h = 0; h < MC_BEATS; h++) begin
        if (beat_write[h]) recent_valid_r[h] <= 1'b1;
        else if (i_ret_alloc_valid && i_ret_alloc.slot == recent_line_r[h])
          recent_valid_r[h] <= 1'b0;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    for (int unsigned h = 0; h < MC_BEATS; h++) begin
      if (beat_write[h]) begin
        recent_line_r[h] <= i_rd_beat.tag.index[RET_W-1:0];
        recent_word_r[h] <= {i_rd_beat.poison, i_rd_beat.data};
      end
    end
  end

  // BEAT ISSUE
  // The next beat of the line at the issue pointer goes into the R queue one cycle after a RAM
  // read, or in this cycle as zeros for an error line, from the recent-beat flops or straight
  // from the decoder. A same-cycle beat waits while a RAM read is landing, so the queue takes
  // one beat a cycle.
  typedef struct packed {
    mc_id_t     id;
    logic [1:0] resp;
    logic       last;
  } r_tag_t;

  typedef struct packed {
    r_tag_t               tag;
    beat_flags_t          user;
    logic [MC_DATA_W-1:0] data;
  } r_entry_t;

  ret_header_t                issue_header;
  logic                       issue_valid;
  logic        [     RET_W:0] unissued_r;  // lines allocated and not yet sent into the R queue
  logic                       issue_half;
  logic                       issue_last;
  r_tag_t                     issue_tag;
  logic                       bypass_hit;
  logic                       recent_hit;
  logic                       credit;
  logic                       issue_read;
  logic                       issue_now;  // bypass or zero beat
  logic                       issue_step;
  logic                       landing_r;  // RAM read data arrives this cycle
  logic                       landing_half_r;
  r_tag_t                     landing_tag_r;

  r_entry_t    [RQ_DEPTH-1:0] r_queue_r;
  logic        [         1:0] r_count_r;
  logic                       r_pop;
  logic                       r_push;
  logic                       r_push_index;
  r_entry_t                   r_push_entry;

  assign issue_header = header_r[issue_ptr_r];
  // A line that R is done with can stay allocated while a late half lands, so the ring can be
  // full with the issue pointer back on that line. The count of unissued lines tells it apart.
  assign issue_valid = unissued_r != '0;
  assign issue_half = issue_header.burst.first_beat ^ issue_beat_r[0];
  assign issue_last = issue_header.no_data ? (issue_beat_r == issue_header.len) :
      (issue_beat_r[0] == issue_header.burst.two_beats);
  assign issue_tag = '{
          id: issue_header.id,
          resp: issue_header.no_data ? issue_header.resp : MC_RESP_OKAY,
          last: issue_last
      };

  assign r_pop = o_s_rvalid && i_s_rready;
  assign credit = (3'(r_count_r) + 3'(landing_r)) <= (3'(RQ_DEPTH - 1) + 3'(r_pop));
  assign bypass_hit = host_beat && (i_rd_beat.tag.index[RET_W-1:0] == issue_ptr_r) &&
      (i_rd_beat.beat == issue_half);
  assign recent_hit = recent_valid_r[issue_half] && (recent_line_r[issue_half] == issue_ptr_r);

  always_comb begin
    issue_read = 1'b0;
    issue_now  = 1'b0;
    read_half  = '0;
    if (issue_valid && credit) begin
      if (!landing_r && (issue_header.no_data || recent_hit || bypass_hit)) begin
        issue_now = 1'b1;
      end else if (!issue_header.no_data && present_r[issue_ptr_r][issue_half] &&
                   !beat_write[issue_half]) begin
        issue_read = 1'b1;
        read_half[issue_half] = 1'b1;
      end
    end
  end

  assign issue_step = issue_read || issue_now;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      issue_ptr_r  <= '0;
      issue_beat_r <= '0;
      landing_r    <= 1'b0;
      unissued_r   <= '0;
    end else begin
      landing_r <= issue_read;
      unissued_r <= unissued_r + (RET_W + 1)'(i_ret_alloc_valid) -
          (RET_W + 1)'(issue_step && issue_last);
      if (issue_step) begin
        if (issue_last) begin
          issue_ptr_r  <= issue_ptr_r + 1'b1;
          issue_beat_r <= '0;
        end else begin
          issue_beat_r <= issue_beat_r + 1'b1;
        end
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (issue_read) begin
      landing_half_r <= issue_half;
      landing_tag_r  <= issue_tag;
    end
  end

  // R QUEUE
  always_comb begin
    r_push = landing_r || issue_now;
    if (landing_r) begin
      r_push_entry = '{
          tag: landing_tag_r,
          user: ram_rdata[landing_half_r][MC_DATA_W+:MC_WORDS_PER_BEAT],
          data: ram_rdata[landing_half_r][MC_DATA_W-1:0]
      };
    end else if (issue_header.no_data) begin
      r_push_entry = '{tag: issue_tag, user: '0, data: '0};
    end else if (recent_hit) begin
      r_push_entry = '{
          tag: issue_tag,
          user: recent_word_r[issue_half][MC_DATA_W+:MC_WORDS_PER_BEAT],
          data: recent_word_r[issue_half][MC_DATA_W-1:0]
      };
    end else begin
      r_push_entry = '{tag: issue_tag, user: i_rd_beat.poison, data: i_rd_beat.data};
    end
  end

  assign r_push_index = 1'(r_count_r - 2'(r_pop));

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) r_count_r <= '0;
    else r_count_r <= r_count_r + 2'(r_push) - 2'(r_pop);
  end

  always_ff @(posedge i_clk) begin
    if (r_pop) r_queue_r[0] <= r_queue_r[1];
    if (r_push) r_queue_r[r_push_index] <= r_push_entry;
  end

  assign o_s_rvalid = r_count_r != '0;
  assign o_s_rid    = r_queue_r[0].tag.id;
  assign o_s_rresp  = r_queue_r[0].tag.resp;
  assign o_s_rlast  = r_queue_r[0].tag.last;
  assign o_s_ruser  = r_queue_r[0].user;
  assign o_s_rdata  = r_queue_r[0].data;

  // LINE STATE
  // A line is freed only once R is done with it and both halves are written. The write queue
  // copies both beats and DRAM returns both beats even for a one-beat burst, and the late half
  // must not land in the line after it has been handed out again.
  logic                     line_done;
  logic     [RET_LINES-1:0] r_done_r;
  ret_idx_t                 r_line_r;  // line of the R queue head
  logic                     free_line;
  logic                     ret_free_r;

  assign line_done = r_pop && o_s_rlast;
  assign free_line = line_valid_r[free_ptr_r] &&
      (r_done_r[free_ptr_r] || (line_done && r_line_r == free_ptr_r)) &&
      (header_r[free_ptr_r].no_data || (&present_r[free_ptr_r]));

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      line_valid_r <= '0;
      present_r    <= '0;
      r_done_r     <= '0;
      alloc_ptr_r  <= '0;
      r_line_r     <= '0;
      free_ptr_r   <= '0;
      ret_free_r   <= 1'b0;
    end else begin
      ret_free_r <= free_line;
      if (line_done) begin
        r_done_r[r_line_r] <= 1'b1;
        r_line_r           <= r_line_r + 1'b1;
      end
      if (free_line) begin
        line_valid_r[free_ptr_r] <= 1'b0;
        present_r[free_ptr_r]    <= '0;
        r_done_r[free_ptr_r]     <= 1'b0;
        free_ptr_r               <= free_ptr_r + 1'b1;
      end
      if (i_ret_alloc_valid) begin
        line_valid_r[i_ret_alloc.slot] <= 1'b1;
        alloc_ptr_r                    <= alloc_ptr_r + 1'b1;
      end
      if (host_beat) present_r[i_rd_beat.tag.index[RET_W-1:0]][i_rd_beat.beat] <= 1'b1;
      if (copy_fire) present_r[i_copy.slot][i_copy.beat] <= 1'b1;
    end
  end

  assign o_ret_free = ret_free_r;

  logic unused_bits;
  assign unused_bits = ^{
          i_rd_beat.corrected,
          i_rd_beat.tag.index[WRQ_W-1:RET_W],
          i_cfg.timing,
          i_cfg.refresh_enable,
          i_cfg.adaptive_page,
          i_cfg.drain_high,
          i_cfg.drain_low,
          i_cfg.age_limit,
          i_cfg.rfm_enable,
          i_cfg.rfm_all,
          i_cfg.raaimt,
          i_cfg.raammt,
          i_cfg.raa_ref_dec,
          i_cfg.prac_enable,
          i_cfg.abo_rfms,
          i_cfg.abo_window,
          i_cfg.ctrlupd_enable,
          i_cfg.ctrlupd_interval,
          i_cfg.ctrlupd_time,
          i_cfg.phyupd_resp,
          i_cfg.mark_valid,
          i_cfg.mark_device,
          i_cfg.scrub_enable,
          i_cfg.demand_writeback,
          i_cfg.scrub_first,
          i_cfg.scrub_last,
          i_cfg.scrub_interval
      };

  // ASSERTIONS
`ifndef SYNTHESIS
  // AXI handshakes, both directions
  a_aw_stable :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_s_awvalid && !o_s_awready |=> i_s_awvalid && $stable(
      {i_s_awid, i_s_awaddr, i_s_awlen, i_s_awsize, i_s_awburst}
  ));
  a_w_stable :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_s_wvalid && !o_s_wready |=> i_s_wvalid && $stable(
      {i_s_wdata, i_s_wstrb, i_s_wlast, i_s_wuser}
  ));
  a_ar_stable :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_s_arvalid && !o_s_arready |=> i_s_arvalid && $stable(
      {i_s_arid, i_s_araddr, i_s_arlen, i_s_arsize, i_s_arburst}
  ));
  a_b_stable :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_s_bvalid && !i_s_bready |=> o_s_bvalid && $stable(
      {o_s_bid, o_s_bresp}
  ));
  a_r_stable :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_s_rvalid && !i_s_rready |=> o_s_rvalid && $stable(
      {o_s_rid, o_s_rdata, o_s_rresp, o_s_rlast, o_s_ruser}
  ));
  a_wr_stable :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_wr_valid && !i_wr_ready |=> o_wr_valid && $stable(
      o_wr_req
  ));

  // Read push
  a_ar_pushed_next_cycle :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) ar_fire |=> rd_push);
  a_space2_within_space :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_host_space2 |-> i_host_space);

  // Return ring
  a_alloc_in_ring_order :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_ret_alloc_valid |-> i_ret_alloc.slot == alloc_ptr_r);
  a_ring_no_overflow :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_ret_alloc_valid |-> !line_valid_r[i_ret_alloc.slot]);
  a_beat_to_live_line :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      host_beat |-> line_valid_r[i_rd_beat.tag.index[RET_W-1:0]] &&
      !header_r[i_rd_beat.tag.index[RET_W-1:0]].no_data);
  a_copy_to_live_line :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      copy_fire |-> line_valid_r[i_copy.slot] && !header_r[i_copy.slot].no_data);
  a_issue_live_line :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      issue_valid |-> line_valid_r[issue_ptr_r] && !r_done_r[issue_ptr_r]);
  a_read_only_present :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      issue_read |-> present_r[issue_ptr_r][issue_half]);
  a_recent_only_present :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      issue_now && !issue_header.no_data && !bypass_hit |-> present_r[issue_ptr_r][issue_half]);
  a_r_queue_bound :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      r_count_r <= 2'(RQ_DEPTH) && !(r_push && !r_pop && r_count_r == 2'(RQ_DEPTH)));
  a_r_from_live_line :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_s_rvalid |-> line_valid_r[r_line_r]);
  a_beat_written_once :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      host_beat |-> !present_r[i_rd_beat.tag.index[RET_W-1:0]][i_rd_beat.beat]);
  a_copy_written_once :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      copy_fire |-> !present_r[i_copy.slot][i_copy.beat]);

  // Write gather
  a_w_within_burst :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      aw_head_valid && aw_head.resp == MC_RESP_OKAY && slot_count_r[drain_r] == 2'd2 |->
      aw_head.burst.two_beats);
`endif

endmodule
