// APB master

class mgw_dm_apb;
  virtual mgw_dm_tb_if vif;
  semaphore            bus_lock;
  bit                  last_error;
  int                  last_wait;

  function new(virtual mgw_dm_tb_if vif);
    this.vif = vif;
    bus_lock = new(1);
  endfunction

  // Run one transfer. The setup phase starts in the current cycle.
  task transfer(bit write, bit [12:0] address, bit [31:0] wdata, bit [3:0] strobe,
                output bit [31:0] rdata, output bit error);
    bit ready;
    vif.psel    <= 1'b1;
    vif.penable <= 1'b0;
    vif.pwrite  <= write;
    vif.paddr   <= address;
    vif.pwdata  <= write ? wdata : 32'd0;
    vif.pstrb   <= write ? strobe : 4'd0;
    vif.pprot   <= 3'd0;
    @(posedge vif.clk);
    vif.penable <= 1'b1;
    // Sample the response at the falling edge before the edge that ends the access, so that
    // both simulators see pready, prdata and pslverr as the register file drives them then.
    last_wait = -1;
    do begin
      @(negedge vif.clk);
      last_wait++;
      ready = vif.pready;
      rdata = vif.prdata;
      error = vif.pslverr;
      @(posedge vif.clk);
    end while (!ready);
    vif.psel    <= 1'b0;
    vif.penable <= 1'b0;
    vif.pwrite  <= 1'b0;
  endtask

  task write(bit [12:0] address, bit [31:0] data, bit [3:0] strobe = 4'hF);
    bit [31:0] unused;
    bus_lock.get();
    @(posedge vif.clk);
    transfer(1'b1, address, data, strobe, unused, last_error);
    bus_lock.put();
  endtask

  task read(bit [12:0] address, output bit [31:0] data);
    bus_lock.get();
    @(posedge vif.clk);
    transfer(1'b0, address, 32'd0, 4'd0, data, last_error);
    bus_lock.put();
  endtask

  // Start a transfer at once, without the leading edge, for accesses timed to a reset
  task write_now(bit [12:0] address, bit [31:0] data, bit [3:0] strobe = 4'hF);
    bit [31:0] unused;
    bus_lock.get();
    transfer(1'b1, address, data, strobe, unused, last_error);
    bus_lock.put();
  endtask

  task read_now(bit [12:0] address, output bit [31:0] data);
    bus_lock.get();
    transfer(1'b0, address, 32'd0, 4'd0, data, last_error);
    bus_lock.put();
  endtask
endclass
