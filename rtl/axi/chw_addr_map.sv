// Address map stage: line address to DRAM line, with DECERR detection.
// Every DRAM line bit takes the line-address bit its select names, then each
// bank bit is XORed with the parity of the row bits its mask picks. The result
// is registered by default, so the stage is a wide mux and an XOR tree between
// flops. Without OUT_REGISTER the stage is a wire and the caller times it.
module chw_addr_map
  import chw_pkg::*;
  import chw_axi_pkg::*;
#(
    parameter int SID_BITS = 2,
    parameter int CTX_BITS = 1,
    parameter bit OUT_REGISTER = 1'b1
) (
    // A wire stage leaves the clock and reset unused
    /* verilator lint_off UNUSEDSIGNAL */
    input  logic                      clk,
    input  logic                      rst_n,
    /* verilator lint_on UNUSEDSIGNAL */
    input  map_cfg_t                  cfg_map,
    input  logic                      in_valid,
    output logic                      in_ready,
    input  axi_line_t                 in_line,
    input  logic       [CTX_BITS-1:0] in_ctx,
    output logic                      out_valid,
    input  logic                      out_ready,
    output dram_line_t                out_line,
    output logic                      out_decerr,
    output logic       [CTX_BITS-1:0] out_ctx
);

  localparam int SEL_RANGE = 1 << LINE_ADDR_SEL_BITS;
  localparam int USED_BANK_BITS = BA_BITS + SID_BITS;

  logic [SEL_RANGE-1:0] line_padded;
  logic [LINE_ADDR_BITS-1:0] selected_bits;
  dram_line_t selected_line;
  dram_line_t mapped_line;
  logic capacity_miss;
  logic train_hit;

  // Bit select
  assign line_padded = SEL_RANGE'(in_line);

  always_comb begin
    for (int bit_index = 0; bit_index < LINE_ADDR_BITS; bit_index++) begin
      selected_bits[bit_index] = line_padded[cfg_map.sel[bit_index]];
    end
  end

  assign selected_line = dram_line_t'(selected_bits);

  // Bank hash, with SID bits beyond the build held at zero
  always_comb begin
    mapped_line = selected_line;
    for (int bank_bit = 0; bank_bit < BANK_BITS; bank_bit++) begin
      if (bank_bit < USED_BANK_BITS) begin
        mapped_line.bank[bank_bit] = selected_line.bank[bank_bit]
            ^ (^(selected_line.row & cfg_map.xor_mask[bank_bit]));
      end else begin
        mapped_line.bank[bank_bit] = 1'b0;
      end
    end
  end

  // DECERR checks
  assign capacity_miss = {1'b0, in_line} >= (AXI_LINE_BITS + 1)'(cfg_map.capacity_lines);
  assign train_hit = cfg_map.train_row_en && (selected_line.row == cfg_map.train_row);

  // Stage register
  if (OUT_REGISTER) begin : g_register
    logic valid_q;
    dram_line_t line_q;
    logic decerr_q;
    logic [CTX_BITS-1:0] ctx_q;
    logic load;

    assign in_ready = !valid_q || out_ready;
    assign load = in_valid && in_ready;

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) valid_q <= 1'b0;
      else if (in_ready) valid_q <= in_valid;
    end

    always_ff @(posedge clk) begin
      if (load) begin
        line_q <= mapped_line;
        decerr_q <= capacity_miss || train_hit;
        ctx_q <= in_ctx;
      end
    end

    assign out_valid = valid_q;
    assign out_line = line_q;
    assign out_decerr = decerr_q;
    assign out_ctx = ctx_q;

  end else begin : g_wire
    assign in_ready = out_ready;
    assign out_valid = in_valid;
    assign out_line = mapped_line;
    assign out_decerr = capacity_miss || train_hit;
    assign out_ctx = in_ctx;
  end

endmodule
