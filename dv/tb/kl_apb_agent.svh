// APB master

class kl_apb_agent;
  virtual kl_apb_if vif;
  int errors;
  bit verbose;
  int timeout = 1000;

  // One transfer at a time when several threads share the bus. A flag, not
  // a semaphore, because Verilator has no semaphore class.
  bit bus_busy;

  function new(virtual kl_apb_if vif);
    this.vif = vif;
    bus_busy = 0;
    errors   = 0;
    verbose  = 0;
    idle();
  endfunction

  function void idle();
    vif.psel = 0;
    vif.penable = 0;
    vif.pwrite = 0;
    vif.paddr = '0;
    vif.pwdata = '0;
    vif.pstrb = '0;
    vif.pprot = '0;
  endfunction

  // One transfer: setup, then access until PREADY
  task transfer(bit write, bit [15:0] addr, bit [31:0] wdata, output bit [31:0] rdata,
                output bit err);
    int waited;
    while (bus_busy) @(posedge vif.clk);
    bus_busy = 1;
    @(posedge vif.clk);
    #(DRIVE_DELAY);
    vif.psel = 1;
    vif.penable = 0;
    vif.pwrite = write;
    vif.paddr = addr;
    vif.pwdata = write ? wdata : '0;
    vif.pstrb = write ? 4'hf : 4'h0;
    vif.pprot = '0;
    @(posedge vif.clk);
    #(DRIVE_DELAY);
    vif.penable = 1;
    waited = 0;
    forever begin
      #(SAMPLE_DELAY - DRIVE_DELAY);
      if (vif.pready === 1'b1) break;
      waited++;
      if (waited > timeout) begin
        errors++;
        $error("[APB] no PREADY for %0d cycles at address %h", timeout, addr);
        break;
      end
      @(posedge vif.clk);
      #(DRIVE_DELAY);
    end
    rdata = vif.prdata;
    err   = vif.pslverr === 1'b1;
    @(posedge vif.clk);
    #(DRIVE_DELAY);
    idle();
    bus_busy = 0;
    if (verbose)
      $display(
          "[APB] %s %h data %h err %0d", write ? "write" : "read", addr, write ? wdata : rdata, err
      );
  endtask

  task write(bit [15:0] addr, bit [31:0] wdata, output bit err);
    bit [31:0] unused;
    transfer(1, addr, wdata, unused, err);
  endtask

  task read(bit [15:0] addr, output bit [31:0] rdata, output bit err);
    transfer(0, addr, '0, rdata, err);
  endtask

  // Accesses that are expected to succeed
  task write_ok(bit [15:0] addr, bit [31:0] wdata);
    bit err;
    write(addr, wdata, err);
    if (err) begin
      errors++;
      $error("[APB] write of %h to %h answered PSLVERR", wdata, addr);
    end
  endtask

  task read_ok(bit [15:0] addr, output bit [31:0] rdata);
    bit err;
    read(addr, rdata, err);
    if (err) begin
      errors++;
      $error("[APB] read of %h answered PSLVERR", addr);
    end
  endtask
endclass
