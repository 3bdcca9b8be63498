// Data-path limits and burst layouts shared by chw_wdp and chw_rdp
package chw_dp_pkg;

  import chw_pkg::*;

  // Each constant below serves one of the two data-path units or a checker
  /* verilator lint_off UNUSEDPARAM */

  // Latency ranges in CK (MR1 OP[4:0] for WL, Table 13 for RL)
  localparam int MIN_LATENCY = 4;
  localparam int MAX_WL = 31;
  localparam int MAX_RL = 63;

  // Write bursts between their copy from the slot holding and the bus: up to
  // ten frame cycles of grants at one burst per 2 CK
  localparam int WR_QUEUE_DEPTH = 16;

  // Read tags from the grant to the capture of the burst's first UI: up to
  // 25 cycles of grants at one burst per 2 CK
  localparam int TAG_QUEUE_DEPTH = 64;

  // Partly assembled ROB lines, one per window slot at most
  localparam int ASSEMBLY_ENTRIES = WINDOW_DEPTH;
  localparam int COMPLETION_DEPTH = 2;
  localparam int EVENT_DEPTH = 4;

  // RMW and training halves arrive at up to 1.5 per cycle and leave at one.
  // A run of RMW reads covers at most the write queue's 64 entries of two
  // halves, because those entries then need the bus for their writes, so at
  // most 43 halves wait.
  localparam int HALF_QUEUE_DEPTH = 64;
  /* verilator lint_on UNUSEDPARAM */

  typedef logic [BURST_UI-1:0][DQ_BITS-1:0] burst_dq_t;
  typedef logic [BURST_UI-1:0][ECC_BITS-1:0] burst_ecc_t;

  typedef struct packed {
    burst_dq_t  dq;
    burst_ecc_t ecc;
  } burst_t;

  // One CK lane, half a burst
  typedef struct packed {
    logic [UI_PER_CK-1:0][DQ_BITS-1:0]  dq;
    logic [UI_PER_CK-1:0][ECC_BITS-1:0] ecc;
  } burst_lane_t;

  // Read tag queue entry
  typedef struct packed {
    read_tag_t tag;
    dram_line_t line;
    logic dbi_reset;
  } rd_tag_entry_t;

  // Received burst on its way through the decoder
  typedef struct packed {
    read_tag_t tag;
    dram_line_t line;
    logic dbi_error;
    logic dpar_error;
    logic sev_valid;
    logic [SEV_BITS-1:0] sev_code;
  } rd_burst_info_t;

  // Training pattern A, the same in every byte of DQ: bits 0 to 3 are high
  // in UI u when u % 3 is not 0, bits 4 to 7 when u % 3 is 2. Per byte the
  // data turns over four or eight bits at each UI boundary, so under DBIac
  // the eight-bit turns move only DBI and the four-bit ones keep its level.
  // Every DQ pin and the DBI pin of every byte then toggle within the burst
  // whatever the previous bus state. ECC pin e carries (ui + 32 + e) & 1.
  // Pattern B is the inverse of A.
  function automatic burst_t train_pattern(input logic inverse);
    burst_t pattern;
    for (int ui = 0; ui < BURST_UI; ui++) begin
      for (int pin = 0; pin < DQ_BITS; pin++) begin
        pattern.dq[ui][pin] = ((pin % 8 < 4) ? (ui % 3 != 0) : (ui % 3 == 2)) ^ inverse;
      end
      for (int pin = 0; pin < ECC_BITS; pin++) begin
        pattern.ecc[ui][pin] = 1'((ui + DQ_BITS + pin) % 2) ^ inverse;
      end
    end
    return pattern;
  endfunction

  // DBIac rule for a received byte against the previous UI on the bus
  function automatic logic dbi_rule(input logic [7:0] data, input logic [7:0] previous,
                                    input logic previous_dbi);
    logic [3:0] count;
    count = '0;
    for (int bit_index = 0; bit_index < 8; bit_index++) begin
      count += 4'(data[bit_index] ^ previous[bit_index]);
    end
    return (count > 4'd4) || ((count == 4'd4) && previous_dbi);
  endfunction

  function automatic logic [SEV_BITS-1:0] sev_max(input logic [SEV_BITS-1:0] a,
                                                  input logic [SEV_BITS-1:0] b);
    return (a > b) ? a : b;
  endfunction

  function automatic logic byte_flips(input logic [7:0] data, input logic [7:0] previous);
    logic [3:0] count;
    count = '0;
    for (int bit_index = 0; bit_index < 8; bit_index++) begin
      count += 4'(data[bit_index] ^ previous[bit_index]);
    end
    return count > 4'd4;
  endfunction

endpackage
