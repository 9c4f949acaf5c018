// Single-port RAM wrapper with one read or one write per cycle.
module cml_sram_1p #(
    parameter int unsigned DEPTH = 256,
    parameter int unsigned WIDTH = 64,
    parameter int unsigned READ_LATENCY = 1,  // 2 adds an input stage, 3 also an output stage
    localparam int unsigned ADDR_W = $clog2(DEPTH)
) (
    input  logic              i_clk,
    input  logic              i_en,
    input  logic              i_we,
    input  logic [ADDR_W-1:0] i_addr,
    input  logic [ WIDTH-1:0] i_wdata,
    output logic [ WIDTH-1:0] o_rdata   // READ_LATENCY cycles after a read, held until the next
);

  localparam bit IN_STAGE = READ_LATENCY > 1;
  localparam bit OUT_STAGE = READ_LATENCY > 2;

  if (READ_LATENCY < 1 || READ_LATENCY > 3) begin : g_bad_latency
    $error("cml_sram_1p: READ_LATENCY must be 1, 2 or 3");
  end

`ifdef SYNTHESIS
  // TILE CATALOGUE
  // ASAP7 fakeram macros with their footprint in square microns, halo
  // included. The wrapper tiles the one kind that gives the smallest total.
  localparam int unsigned FLOP_MAX_BITS = 4096;
  localparam int unsigned KINDS = 9;

  typedef enum int unsigned {
    RAM_2048X39 = 0,
    RAM_256X256 = 1,
    RAM_256X128 = 2,
    RAM_256X64  = 3,
    RAM_256X34  = 4,
    RAM_256X32  = 5,
    RAM_128X64  = 6,
    RAM_64X256  = 7,
    RAM_32X46   = 8
  } tile_kind_e;

  typedef struct packed {
    int unsigned depth;
    int unsigned width;
    int unsigned footprint;
  } tile_t;

  function automatic tile_t tile_info(input int unsigned kind);
    case (kind)
      RAM_2048X39: return '{depth: 2048, width: 39, footprint: 4151};
      RAM_256X256: return '{depth: 256, width: 256, footprint: 3278};
      RAM_256X128: return '{depth: 256, width: 128, footprint: 1823};
      RAM_256X64:  return '{depth: 256, width: 64, footprint: 953};
      RAM_256X34:  return '{depth: 256, width: 34, footprint: 595};
      RAM_256X32:  return '{depth: 256, width: 32, footprint: 569};
      RAM_128X64:  return '{depth: 128, width: 64, footprint: 530};
      RAM_64X256:  return '{depth: 64, width: 256, footprint: 1892};
      default:     return '{depth: 32, width: 46, footprint: 153};
    endcase
  endfunction

  function automatic int unsigned tiling_cost(input int unsigned kind);
    tile_t tile;
    tile = tile_info(kind);
    return ((DEPTH + tile.depth - 1) / tile.depth) * ((WIDTH + tile.width - 1) / tile.width) *
        tile.footprint;
  endfunction

  function automatic int unsigned best_kind();
    int unsigned best;
    best = 0;
    for (int unsigned kind = 1; kind < KINDS; kind++) begin
      if (tiling_cost(kind) < tiling_cost(best)) best = kind;
    end
    return best;
  endfunction

  localparam bit USE_MACROS = DEPTH * WIDTH > FLOP_MAX_BITS;
`else
  localparam bit USE_MACROS = 1'b0;
`endif

  // Array output, one cycle after the access reaches the array
  logic [WIDTH-1:0] array_rdata;

  if (!USE_MACROS) begin : g_flops
    logic              array_en;
    logic              array_we;
    logic [ADDR_W-1:0] array_addr;
    logic [ WIDTH-1:0] array_wdata;

    // INPUT STAGE
    // The stage has no reset. It follows i_en, which the user holds low in reset.
    if (IN_STAGE) begin : g_in_stage
      logic              en_r;
      logic              we_r;
      logic [ADDR_W-1:0] addr_r;
      logic [ WIDTH-1:0] wdata_r;

      always_ff @(posedge i_clk) begin
        en_r    <= i_en;
        we_r    <= i_we;
        addr_r  <= i_addr;
        wdata_r <= i_wdata;
      end

      assign array_en    = en_r;
      assign array_we    = we_r;
      assign array_addr  = addr_r;
      assign array_wdata = wdata_r;
    end else begin : g_no_in_stage
      assign array_en    = i_en;
      assign array_we    = i_we;
      assign array_addr  = i_addr;
      assign array_wdata = i_wdata;
    end

    // BEHAVIOURAL MODEL
    logic [WIDTH-1:0] memory[DEPTH];

    always_ff @(posedge i_clk) begin
      if (array_en) begin
        if (array_we) memory[array_addr] <= array_wdata;
        else array_rdata <= memory[array_addr];
      end
    end

  end else begin : g_macros
`ifdef SYNTHESIS

    localparam int unsigned KIND = best_kind();
    localparam tile_t TILE = tile_info(KIND);
    localparam int unsigned TILE_DEPTH = TILE.depth;
    localparam int unsigned TILE_WIDTH = TILE.width;
    localparam int unsigned TILE_ADDR_W = $clog2(TILE_DEPTH);
    localparam int unsigned ROWS = (DEPTH + TILE_DEPTH - 1) / TILE_DEPTH;
    localparam int unsigned COLS = (WIDTH + TILE_WIDTH - 1) / TILE_WIDTH;
    localparam int unsigned ROW_W = (ROWS > 1) ? $clog2(ROWS) : 1;
    localparam int unsigned PADDED_W = COLS * TILE_WIDTH;

    logic [      ROW_W-1:0] row;
    logic [   PADDED_W-1:0] tile_wdata;
    logic [       ROWS-1:0] tile_en;
    logic [       ROWS-1:0] tile_we;
    logic [TILE_ADDR_W-1:0] tile_addr  [ROWS];
    logic [   PADDED_W-1:0] tile_rdata [ROWS];
    logic [   PADDED_W-1:0] read_data;

    if (ROWS > 1) begin : g_rows
      assign row = i_addr[ADDR_W-1:TILE_ADDR_W];
    end else begin : g_one_row
      assign row = '0;
    end

    // INPUT STAGE
    // Every tile row has its own copy of the address and controls, so no flop drives more than
    // one row of tiles. The keep attribute stops synthesis from merging the copies. The stage
    // has no reset. It follows i_en, which the user holds low in reset.
    for (genvar r = 0; r < ROWS; r++) begin : g_row_input
      logic row_en;
      assign row_en = i_en && (row == ROW_W'(r));

      if (IN_STAGE) begin : g_in_stage
        logic                   en_r;
        logic                   we_r;
        logic [TILE_ADDR_W-1:0] addr_r;

        (* keep *)
        always_ff @(posedge i_clk) begin
          en_r   <= row_en;
          we_r   <= i_we;
          addr_r <= TILE_ADDR_W'(i_addr);
        end

        assign tile_en[r]   = en_r;
        assign tile_we[r]   = we_r;
        assign tile_addr[r] = addr_r;
      end else begin : g_no_in_stage
        assign tile_en[r]   = row_en;
        assign tile_we[r]   = i_we;
        assign tile_addr[r] = TILE_ADDR_W'(i_addr);
      end
    end

    if (IN_STAGE) begin : g_wdata_stage
      logic [PADDED_W-1:0] wdata_r;

      always_ff @(posedge i_clk) begin
        wdata_r <= PADDED_W'(i_wdata);
      end

      assign tile_wdata = wdata_r;
    end else begin : g_no_wdata_stage
      assign tile_wdata = PADDED_W'(i_wdata);
    end

    // ROW SELECT
    // Tiles hold rd_out between reads, so the select only moves on a read and the output stays
    // valid through writes and idle cycles. A one-hot copy per tile column keeps the select
    // fanout to one column of AND gates.
    if (ROWS > 1) begin : g_row_select
      logic [ROWS-1:0] tile_read;
      assign tile_read = tile_en & ~tile_we;

      for (genvar c = 0; c < COLS; c++) begin : g_col_select
        logic [      ROWS-1:0] select_r;
        logic [TILE_WIDTH-1:0] column_data;

        (* keep *)
        always_ff @(posedge i_clk) begin
          if (tile_read != '0) select_r <= tile_read;
        end

        always_comb begin
          column_data = '0;
          for (int unsigned r = 0; r < ROWS; r++) begin
            column_data |= tile_rdata[r][c*TILE_WIDTH+:TILE_WIDTH] & {TILE_WIDTH{select_r[r]}};
          end
        end

        assign read_data[c*TILE_WIDTH+:TILE_WIDTH] = column_data;
      end
    end else begin : g_single_row
      assign read_data = tile_rdata[0];
    end

    assign array_rdata = read_data[WIDTH-1:0];

    if (PADDED_W > WIDTH) begin : g_pad
      logic unused_pad;
      assign unused_pad = ^read_data[PADDED_W-1:WIDTH];
    end

    // TILE ARRAY
    for (genvar r = 0; r < ROWS; r++) begin : g_row
      for (genvar c = 0; c < COLS; c++) begin : g_col
        logic [TILE_WIDTH-1:0] wd;
        logic [TILE_WIDTH-1:0] rd;
        assign wd = tile_wdata[c*TILE_WIDTH+:TILE_WIDTH];
        assign tile_rdata[r][c*TILE_WIDTH+:TILE_WIDTH] = rd;

        if (KIND == RAM_2048X39) begin : g_2048x39
          fakeram7_2048x39 u_tile (
              .clk    (i_clk),
              .ce_in  (tile_en[r]),
              .we_in  (tile_we[r]),
              .addr_in(tile_addr[r]),
              .wd_in  (wd),
              .rd_out (rd)
          );
        end else if (KIND == RAM_256X256) begin : g_256x256
          fakeram7_256x256 u_tile (
              .clk    (i_clk),
              .ce_in  (tile_en[r]),
              .we_in  (tile_we[r]),
              .addr_in(tile_addr[r]),
              .wd_in  (wd),
              .rd_out (rd)
          );
        end else if (KIND == RAM_256X128) begin : g_256x128
          fakeram_256x128 u_tile (
              .clk    (i_clk),
              .ce_in  (tile_en[r]),
              .we_in  (tile_we[r]),
              .addr_in(tile_addr[r]),
              .wd_in  (wd),
              .rd_out (rd)
          );
        end else if (KIND == RAM_256X64) begin : g_256x64
          fakeram_256x64 u_tile (
              .clk    (i_clk),
              .ce_in  (tile_en[r]),
              .we_in  (tile_we[r]),
              .addr_in(tile_addr[r]),
              .wd_in  (wd),
              .rd_out (rd)
          );
        end else if (KIND == RAM_256X34) begin : g_256x34
          fakeram7_256x34 u_tile (
              .clk    (i_clk),
              .ce_in  (tile_en[r]),
              .we_in  (tile_we[r]),
              .addr_in(tile_addr[r]),
              .wd_in  (wd),
              .rd_out (rd)
          );
        end else if (KIND == RAM_256X32) begin : g_256x32
          fakeram7_256x32 u_tile (
              .clk    (i_clk),
              .ce_in  (tile_en[r]),
              .we_in  (tile_we[r]),
              .addr_in(tile_addr[r]),
              .wd_in  (wd),
              .rd_out (rd)
          );
        end else if (KIND == RAM_128X64) begin : g_128x64
          fakeram7_128x64 u_tile (
              .clk    (i_clk),
              .ce_in  (tile_en[r]),
              .we_in  (tile_we[r]),
              .addr_in(tile_addr[r]),
              .wd_in  (wd),
              .rd_out (rd)
          );
        end else if (KIND == RAM_64X256) begin : g_64x256
          fakeram7_64x256 u_tile (
              .clk    (i_clk),
              .ce_in  (tile_en[r]),
              .we_in  (tile_we[r]),
              .addr_in(tile_addr[r]),
              .wd_in  (wd),
              .rd_out (rd)
          );
        end else begin : g_32x46
          fakeram_32x46 u_tile (
              .clk    (i_clk),
              .ce_in  (tile_en[r]),
              .we_in  (tile_we[r]),
              .addr_in(tile_addr[r]),
              .wd_in  (wd),
              .rd_out (rd)
          );
        end
      end
    end

`endif
  end

  // OUTPUT STAGE
  if (OUT_STAGE) begin : g_out_stage
    logic [WIDTH-1:0] rdata_r;

    always_ff @(posedge i_clk) begin
      rdata_r <= array_rdata;
    end

    assign o_rdata = rdata_r;
  end else begin : g_no_out_stage
    assign o_rdata = array_rdata;
  end

  // ASSERTIONS
`ifndef SYNTHESIS
  if (DEPTH != 2 ** ADDR_W) begin : g_range_check
    a_addr_in_range :
    assert property (@(posedge i_clk) i_en |-> i_addr < ADDR_W'(DEPTH));
  end
`endif

endmodule
