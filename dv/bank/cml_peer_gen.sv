// One peer slice: its write-backs, their bank hints and their writes into the controllers.
module cml_peer_gen
  import cml_pkg::*;
  import cml_bank_pkg::*;
(
    input logic        i_clk,
    input logic        i_rst_n,
    input logic [15:0] i_rate,   // write-backs per 10000 cycles

    // HINT
    output logic  o_hint_valid,
    output bank_t o_hint_bank,
    input  logic  i_hint_taken,

    // WRITE INTO THE CONTROLLER MODEL
    output logic  o_write_valid,
    output bank_t o_write_bank,
    output row_t  o_write_row,
    input  logic  i_write_ready
);

  localparam int unsigned PENDING_LIMIT = 8;

  // The write reaches its controller this long after the hint, like a victim that is
  // announced at selection and written back later.
  localparam int unsigned TRANSIT = 12;

  typedef struct {
    bank_t  bank;
    row_t   row;
    longint due;
  } peer_write_t;

  longint now = 0;
  peer_write_t hint_q[$];
  peer_write_t transit_q[$];
  peer_write_t write_q[$];

  always @(posedge i_clk) begin
    peer_write_t entry;
    bit room;
    now++;
    if (!i_rst_n) begin
      hint_q.delete();
      transit_q.delete();
      write_q.delete();
      o_hint_valid  <= 1'b0;
      o_write_valid <= 1'b0;
    end else begin
      // Handshakes at this edge
      if (o_hint_valid && i_hint_taken) begin
        entry = hint_q.pop_front();
        entry.due = now + longint'(TRANSIT);
        transit_q.push_back(entry);
      end
      if (o_write_valid && i_write_ready) void'(write_q.pop_front());
      while (transit_q.size() > 0 && transit_q[0].due <= now) begin
        write_q.push_back(transit_q.pop_front());
      end

      // New write-back
      room = hint_q.size() + transit_q.size() + write_q.size() < PENDING_LIMIT;
      if (i_rate != 0 && room && $urandom_range(9999) < i_rate) begin
        entry.bank = bank_t'($urandom());
        entry.row  = row_t'($urandom());
        hint_q.push_back(entry);
      end

      o_hint_valid <= (hint_q.size() > 0);
      if (hint_q.size() > 0) o_hint_bank <= hint_q[0].bank;
      o_write_valid <= (write_q.size() > 0);
      if (write_q.size() > 0) begin
        o_write_bank <= write_q[0].bank;
        o_write_row  <= write_q[0].row;
      end
    end
  end

endmodule
