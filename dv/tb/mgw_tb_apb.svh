// APB master

class mgw_apb;
  virtual mgw_tb_if vif;
  semaphore         bus_lock;
  bit               last_error;

  function new(virtual mgw_tb_if vif);
    this.vif = vif;
    bus_lock = new(1);
  endfunction

  // Run one transfer. The setup phase starts in the current cycle.
  task transfer(bit write, bit [11:0] address, bit [31:0] wdata, bit [3:0] strobe,
                output bit [31:0] rdata, output bit error);
    vif.psel    <= 1'b1;
    vif.penable <= 1'b0;
    vif.pwrite  <= write;
    vif.paddr   <= address;
    vif.pwdata  <= write ? wdata : 32'd0;
    vif.pstrb   <= write ? strobe : 4'd0;
    vif.pprot   <= 3'd0;
    @(posedge vif.clk);
    vif.penable <= 1'b1;
    do @(posedge vif.clk); while (!vif.pready);
    rdata = vif.prdata;
    error = vif.pslverr;
    vif.psel    <= 1'b0;
    vif.penable <= 1'b0;
    vif.pwrite  <= 1'b0;
  endtask

  task write(bit [11:0] address, bit [31:0] data, bit [3:0] strobe = 4'hF);
    bit [31:0] unused;
    bus_lock.get();
    @(posedge vif.clk);
    transfer(1'b1, address, data, strobe, unused, last_error);
    bus_lock.put();
  endtask

  task read(bit [11:0] address, output bit [31:0] data);
    bus_lock.get();
    @(posedge vif.clk);
    transfer(1'b0, address, 32'd0, 4'd0, data, last_error);
    bus_lock.put();
  endtask

  // Snapshot and read all counters
  task read_counters(output longint unsigned counters[`MGW_COUNTERS]);
    bit [31:0] low;
    bit [31:0] high;
    write(12'h038, 32'd1);
    for (int i = 0; i < `MGW_COUNTERS; i++) begin
      read(12'h040 + 12'(8 * i), low);
      read(12'h044 + 12'(8 * i), high);
      counters[i] = {high[15:0], low};
    end
  endtask
endclass
