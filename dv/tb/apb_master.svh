// APB4 master: one transfer at a time, setup then access phase
class apb_master;

  virtual chw_apb_if vif;
  int errors;

  function new(virtual chw_apb_if vif);
    this.vif = vif;
    vif.psel <= 1'b0;
    vif.penable <= 1'b0;
    vif.pwrite <= 1'b0;
    vif.paddr <= '0;
    vif.pwdata <= '0;
    vif.pstrb <= '0;
    vif.pprot <= '0;
  endfunction

  // Starts in the cycle after the call's first clock edge. A read returns at
  // the edge that completes it, a write at the falling edge after that.
  task automatic transfer(input bit write, input bit [APB_ADDR_BITS-1:0] addr,
                          input bit [31:0] wdata, input bit [3:0] strb, output bit [31:0] rdata,
                          output bit slverr);
    int waits;
    vif.psel <= 1'b1;
    vif.penable <= 1'b0;
    vif.pwrite <= write;
    vif.paddr <= addr;
    vif.pwdata <= write ? wdata : $urandom();
    vif.pstrb <= write ? strb : 4'b0;
    vif.pprot <= 3'b000;
    @(posedge vif.clk);
    vif.penable <= 1'b1;
    waits = 0;
    do begin
      @(posedge vif.clk);
      waits++;
      if (waits > 64) begin
        errors++;
        $error("APB %s %h: no PREADY in 64 cycles", write ? "write" : "read", addr);
        break;
      end
    end while (!vif.pready);
    rdata  = vif.prdata;
    slverr = vif.pslverr;
    vif.psel <= 1'b0;
    vif.penable <= 1'b0;

    // A write takes effect at the edge just sampled, whose register updates
    // come after this point. We return at the falling edge behind it, so
    // that the caller and the reference model see the new value and an AXI
    // request sent next is accepted after the PREADY cycle.
    if (write) @(negedge vif.clk);
  endtask

  task automatic write(input bit [APB_ADDR_BITS-1:0] addr, input bit [31:0] data,
                       input bit expect_error = 0);
    bit [31:0] unused;
    bit slverr;
    transfer(1, addr, data, 4'hf, unused, slverr);
    if (slverr != expect_error) begin
      errors++;
      $error("APB write %h: PSLVERR %0d, want %0d", addr, slverr, expect_error);
    end
  endtask

  task automatic read(input bit [APB_ADDR_BITS-1:0] addr, output bit [31:0] data,
                      input bit expect_error = 0);
    bit slverr;
    transfer(0, addr, 0, 4'h0, data, slverr);
    if (slverr != expect_error) begin
      errors++;
      $error("APB read %h: PSLVERR %0d, want %0d", addr, slverr, expect_error);
    end
  endtask

  task automatic check(input bit [APB_ADDR_BITS-1:0] addr, input bit [31:0] want,
                       input bit [31:0] mask = '1, input string what = "");
    bit [31:0] got;
    read(addr, got);
    if ((got & mask) != (want & mask)) begin
      errors++;
      $error("APB read %h %s: %h, want %h (mask %h)", addr, what, got, want, mask);
    end
  endtask

endclass
