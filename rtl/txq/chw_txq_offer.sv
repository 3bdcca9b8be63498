// Offer registers of one queue
//
// P1 registers the queue's best column offer and best ACT offer, chosen by
// the queue's age matrix, and P2 takes them in the next cycle if their
// entries are still eligible. Both are checked in P2 on registered per-entry
// bits and on the offered bank only.
module chw_txq_offer
  import chw_pkg::*;
  import chw_txq_pkg::*;
#(
    parameter int QUEUE_DEPTH = 64
) (
    input  logic                           clk,
    input  logic                           rst_n,
    input  logic                           bg_aware,
    input  logic                           quiesce,
    input  logic                           pick_stalled,
    input  bank_events_t                   bank_events,
    // entries
    input  bank_t        [QUEUE_DEPTH-1:0] entry_bank,
    input  row_t         [QUEUE_DEPTH-1:0] entry_row,
    input  logic         [QUEUE_DEPTH-1:0] entry_ready,
    input  logic         [QUEUE_DEPTH-1:0] entry_aged,
    input  logic         [QUEUE_DEPTH-1:0] group_free,
    input  logic         [QUEUE_DEPTH-1:0] col_base,
    input  logic         [QUEUE_DEPTH-1:0] act_base,
    // age matrix requests and grants
    output logic         [QUEUE_DEPTH-1:0] col_request,
    output logic         [QUEUE_DEPTH-1:0] act_request,
    input  logic         [QUEUE_DEPTH-1:0] col_grant,
    input  logic         [QUEUE_DEPTH-1:0] act_grant,
    // column offer
    output logic                           col_valid,
    output logic         [QUEUE_DEPTH-1:0] col_entry,
    output pick_class_t                    col_class,
    // ACT offer
    output logic                           act_valid,
    output bank_t                          act_bank,
    output row_t                           act_row,
    output logic                           act_aged,
    input  logic                           act_take
);

  logic [QUEUE_DEPTH-1:0] col_eligible;
  logic [QUEUE_DEPTH-1:0] act_eligible;
  logic [QUEUE_DEPTH-1:0] col_fresh;
  logic [QUEUE_DEPTH-1:0] act_fresh;
  logic fresh_act_ready;
  logic fresh_act_aged;
  bank_t fresh_act_bank;
  row_t fresh_act_row;

  logic col_offer_valid_q;
  logic [QUEUE_DEPTH-1:0] col_offer_q;
  logic act_offer_valid_q;
  logic [QUEUE_DEPTH-1:0] act_offer_q;
  bank_t act_offer_bank_q;
  row_t act_offer_row_q;

  logic held_ok;
  logic held_waiting;
  logic held_ready;
  logic held_aged;
  logic act_load;

  // The readiness copy is a cycle older than an offer needs, so P1 only
  // ranks by it and P2 takes an offer when the copy of its own cycle shows
  // the bank ready
  assign col_eligible = col_base & entry_ready;
  assign act_eligible = act_base & entry_ready;

  // P1 leaves out the entry in the column-offer register and the bank of
  // the ACT-offer register, which may be taken in this cycle. While no pick
  // can be taken, the held column entry stays in the choice. Otherwise an
  // offer that the full window cannot take alternates with the next best
  // entry, and a window that frees a slot every second or fourth cycle
  // would never meet the better one. Ready entries go first by a mask
  // rather than a rank bit, which would widen every compare of the age
  // matrix.
  always_comb begin
    for (int i = 0; i < QUEUE_DEPTH; i++) begin
      col_fresh[i] = col_base[i] && !(col_offer_valid_q && col_offer_q[i] && !pick_stalled);
      act_fresh[i] = act_base[i] && !(act_offer_valid_q && entry_bank[i] == act_offer_bank_q);
    end
    fresh_act_ready = |(act_fresh & entry_ready);
    fresh_act_aged = |(act_fresh & entry_aged & (fresh_act_ready ? entry_ready : '1));
    col_request = |(col_fresh & entry_ready) ? (col_fresh & entry_ready) : col_fresh;
    act_request = fresh_act_ready ? (act_fresh & entry_ready) : act_fresh;
  end

  always_comb begin
    fresh_act_bank = '0;
    fresh_act_row  = '0;
    for (int i = 0; i < QUEUE_DEPTH; i++) begin
      if (act_grant[i]) begin
        fresh_act_bank = fresh_act_bank | entry_bank[i];
        fresh_act_row  = fresh_act_row | entry_row[i];
      end
    end
  end

  // Column offer as P2 sees it
  always_comb begin
    col_valid = col_offer_valid_q && |(col_offer_q & col_eligible);
    col_entry = col_offer_q;
    col_class.aged = |(col_offer_q & entry_aged);
    col_class.group_free = !col_class.aged && bg_aware && |(col_offer_q & group_free);
  end

  // ACT offer as P2 sees it. A grant of the previous cycle to the bank
  // drops it for a cycle, because the entries' readiness copies do not know
  // the grants of other sources yet.
  always_comb begin
    held_ok = act_offer_valid_q && |(act_offer_q & act_eligible) && !quiesce &&
        !bank_touched(act_offer_bank_q, bank_events);
    held_waiting = act_offer_valid_q && |(act_offer_q & act_base);
    held_ready = |(act_offer_q & entry_ready);
    held_aged = |(act_offer_q & entry_aged);
    act_valid = held_ok;
    act_bank = act_offer_bank_q;
    act_row = act_offer_row_q;
    act_aged = held_aged;
  end

  // An ACT offer that was neither taken nor dropped stays, also while it
  // waits for its bank, unless a ready or aged one came up. The column
  // offer is chosen afresh in every cycle, because one kept while the
  // window was full went in with a stale bank-group preference. The take
  // comes late and only enables the load.
  assign act_load = act_take || !held_waiting ||
      (fresh_act_ready && !held_ready) ||
      (fresh_act_ready == held_ready && fresh_act_aged && !held_aged);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      col_offer_valid_q <= 1'b0;
      col_offer_q <= '0;
      act_offer_valid_q <= 1'b0;
      act_offer_q <= '0;
      act_offer_bank_q <= '0;
      act_offer_row_q <= '0;
    end else begin
      col_offer_valid_q <= |col_fresh;
      col_offer_q <= col_grant;
      if (act_load) begin
        act_offer_valid_q <= |act_fresh;
        act_offer_q <= act_grant;
        act_offer_bank_q <= fresh_act_bank;
        act_offer_row_q <= fresh_act_row;
      end
    end
  end

endmodule
