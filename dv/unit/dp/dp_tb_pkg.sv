// Reference pieces shared by the data-path testbenches
package dp_tb_pkg;

  import chw_pkg::*;

  typedef logic [BURST_UI-1:0][DQ_BITS-1:0] burst_dq_t;
  typedef logic [BURST_UI-1:0][ECC_BITS-1:0] burst_ecc_t;

  typedef struct {
    burst_dq_t  dq;
    burst_ecc_t ecc;
  } codeword_t;

  // A vector of the reedsolo file: received word, status and decoded message
  typedef struct {
    int status;
    burst_dq_t dq;
    burst_ecc_t ecc;
    burst_dq_t message;
  } vector_t;

  function automatic void load_vectors(input string path, ref vector_t vectors[$]);
    int file;
    string line;
    logic [RS_SYMBOLS*8-1:0] received;
    logic [DQ_BITS*BURST_UI-1:0] message;
    vector_t vector;
    file = $fopen(path, "r");
    if (file == 0) $fatal(1, "cannot open %s", path);
    while ($fgets(
        line, file
    )) begin
      if (line.len() == 0 || line[0] == "#") continue;
      if ($sscanf(line, "%d %h %h", vector.status, received, message) != 3) begin
        $fatal(1, "bad line %s", line);
      end
      for (int pin = 0; pin < RS_SYMBOLS; pin++) begin
        for (int ui = 0; ui < BURST_UI; ui++) begin
          if (pin < DQ_BITS) begin
            vector.dq[ui][pin] = received[8*pin+ui];
            vector.message[ui][pin] = message[8*pin+ui];
          end else begin
            vector.ecc[ui][pin-DQ_BITS] = received[8*pin+ui];
          end
        end
      end
      vectors.push_back(vector);
    end
    $fclose(file);
  endfunction

  // Clean codewords of the reedsolo vector file, in file order
  function automatic void load_codewords(input string path, ref codeword_t words[$]);
    vector_t vectors[$];
    load_vectors(path, vectors);
    foreach (vectors[k]) begin
      codeword_t word;
      if (vectors[k].status != 0) continue;
      word.dq  = vectors[k].dq;
      word.ecc = vectors[k].ecc;
      words.push_back(word);
    end
  endfunction

  // DBIac as the HBM3 operations chapter states it: count the bits of the
  // byte that change against the previous UI on the bus; invert above four,
  // or at exactly four when the previous DBI was high.
  class dbi_model;
    logic [DBI_BITS-1:0][7:0] bus_dq;
    logic [DBI_BITS-1:0] bus_dbi;

    function new();
      clear();
    endfunction

    function void clear();
      bus_dq  = '0;
      bus_dbi = '0;
    endfunction

    // Encode one UI of raw data; returns the pins and moves the state on.
    // Lanes in wrong_lanes take the other decision, which breaks the rule.
    function void encode(input logic [DQ_BITS-1:0] raw, input bit enable,
                         output logic [DQ_BITS-1:0] pins, output logic [DBI_BITS-1:0] dbi,
                         input logic [DBI_BITS-1:0] wrong_lanes = '0);
      for (int lane = 0; lane < DBI_BITS; lane++) begin
        int changes;
        logic [7:0] data;
        data = raw[8*lane+:8];
        changes = $countones(data ^ bus_dq[lane]);
        dbi[lane] = enable && ((changes > 4) || (changes == 4 && bus_dbi[lane]));
        dbi[lane] ^= wrong_lanes[lane];
        pins[8*lane+:8] = dbi[lane] ? ~data : data;
        bus_dq[lane] = pins[8*lane+:8];
        bus_dbi[lane] = dbi[lane];
      end
    endfunction

    // Check one received UI; returns the lanes whose DBI breaks the rule
    function logic [DBI_BITS-1:0] check(input logic [DQ_BITS-1:0] pins,
                                        input logic [DBI_BITS-1:0] dbi);
      logic [DBI_BITS-1:0] wrong;
      for (int lane = 0; lane < DBI_BITS; lane++) begin
        int changes;
        logic [7:0] data;
        logic want;
        data = dbi[lane] ? ~pins[8*lane+:8] : pins[8*lane+:8];
        changes = $countones(data ^ bus_dq[lane]);
        want = (changes > 4) || (changes == 4 && bus_dbi[lane]);
        wrong[lane] = (want != dbi[lane]);
        bus_dq[lane] = pins[8*lane+:8];
        bus_dbi[lane] = dbi[lane];
      end
      return wrong;
    endfunction
  endclass

endpackage
