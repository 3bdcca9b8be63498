// Open-row tracking for the transaction queue
//
// We keep the open row of every bank from the registered grant broadcast and
// turn each cycle's bank changes into a list of events. Queued entries apply
// the events to their own page state, so a row hit or a closed bank is known
// per entry from flops. The queue's own grants reach the entries through the
// broadcast one cycle later. In that cycle the entries of a changed bank are
// not eligible, and in the grant cycle itself the closing and pending masks
// keep the pick away from the bank.
module chw_txq_bank
  import chw_pkg::*;
  import chw_txq_pkg::*;
#(
    parameter  int SID_BITS  = 2,
    localparam int NUM_BANKS = BANKS_PER_SID << SID_BITS
) (
    input  logic                         clk,
    input  logic                         rst_n,
    input  pc_grants_t                   pack_pc_grants,
    input  bank_t                        read_bank,
    input  row_t                         read_row,
    input  bank_t                        write_bank,
    input  row_t                         write_row,
    output bank_events_t                 bank_events,
    output logic         [MAX_BANKS-1:0] bank_open_q,
    output logic         [MAX_BANKS-1:0] bank_open_now,
    output logic         [MAX_BANKS-1:0] bank_unserved,
    output logic                         read_hit_now,
    output page_t                        read_page_next,
    output page_t                        write_page_next
);

  logic [MAX_BANKS-1:0] unserved_q;  // opened, no column command yet
  row_t [MAX_BANKS-1:0] open_row_q;
  page_t read_page_q;
  page_t write_page_q;

  function automatic bank_event_t row_event(input row_req_t req);
    bank_event_t event_out;
    event_out.valid = 1'b1;
    event_out.kind  = BANK_CLOSE;
    event_out.bank  = req.bank;
    event_out.row   = req.row;
    case (req.cmd)
      ROW_ACT: event_out.kind = BANK_OPEN;
      ROW_PREPB, ROW_REFPB, ROW_RFMPB: event_out.kind = BANK_CLOSE;
      ROW_PREAB, ROW_REFAB, ROW_RFMAB: event_out.kind = BANK_CLOSE_ALL;
      default: event_out.valid = 1'b0;
    endcase
    return event_out;
  endfunction

  function automatic bank_event_t close_event(input logic valid, input col_cmd_e cmd,
                                              input logic auto_pre, input bank_t bank);
    bank_event_t event_out;
    event_out.valid = valid && auto_pre && (cmd == COL_RD || cmd == COL_WR);
    event_out.kind  = BANK_CLOSE;
    event_out.bank  = bank;
    event_out.row   = '0;
    return event_out;
  endfunction

  // Events, oldest first
  always_comb begin
    bank_events = '0;
    if (pack_pc_grants.row.valid) bank_events[0] = row_event(pack_pc_grants.row.req);
    for (int k = 0; k < CAND_PORTS; k++) begin
      bank_events[1+k] = close_event(
        pack_pc_grants.col[k].valid,
        pack_pc_grants.col[k].req.cmd,
        pack_pc_grants.col[k].req.auto_pre,
        pack_pc_grants.col[k].req.bank
      );
    end
  end

  // Bank state
  for (genvar b = 0; b < MAX_BANKS; b++) begin : g_bank
    if (b < NUM_BANKS) begin : g_used
      logic open_next;
      logic served;
      logic opened;

      always_comb begin
        open_next = bank_open_q[b];
        for (int e = 0; e < NUM_BANK_EVENTS; e++) begin
          if (bank_events[e].valid &&
              (bank_events[e].kind == BANK_CLOSE_ALL || bank_events[e].bank == bank_t'(b))) begin
            open_next = (bank_events[e].kind == BANK_OPEN);
          end
        end
      end

      always_comb begin
        opened = bank_events[0].valid && bank_events[0].kind == BANK_OPEN &&
            bank_events[0].bank == bank_t'(b);
        served = !open_next;
        for (int k = 0; k < CAND_PORTS; k++) begin
          served |= pack_pc_grants.col[k].valid && pack_pc_grants.col[k].req.bank == bank_t'(b);
        end
      end

      always_ff @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          bank_open_q[b] <= 1'b0;
          unserved_q[b]  <= 1'b0;
          open_row_q[b]  <= '0;
        end else begin
          bank_open_q[b] <= open_next;
          if (opened || served) unserved_q[b] <= opened && open_next;
          if (bank_events[0].valid && bank_events[0].kind == BANK_OPEN &&
              bank_events[0].bank == bank_t'(b)) begin
            open_row_q[b] <= bank_events[0].row;
          end
        end
      end

      assign bank_open_now[b] = open_next;
    end else begin : g_unused
      assign bank_open_q[b] = 1'b0;
      assign unserved_q[b] = 1'b0;
      assign open_row_q[b] = '0;
      assign bank_open_now[b] = 1'b0;
    end
  end

  assign bank_unserved = unserved_q;

  // Page lookups for the lines being inserted
  always_comb begin
    read_page_q.open = bank_open_q[read_bank];
    read_page_q.hit = bank_open_q[read_bank] && (open_row_q[read_bank] == read_row);
    write_page_q.open = bank_open_q[write_bank];
    write_page_q.hit = bank_open_q[write_bank] && (open_row_q[write_bank] == write_row);
    read_page_next = apply_bank_events(read_page_q, read_bank, read_row, bank_events);
    write_page_next = apply_bank_events(write_page_q, write_bank, write_row, bank_events);

    read_hit_now = read_page_next.hit;
  end

endmodule
