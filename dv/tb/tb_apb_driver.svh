class tb_apb_driver;
  virtual tb_ctl_if vif;
  bit busy;
  bit reserved;
  int max_wait = 16;
  longint unsigned accesses;

  function new(virtual tb_ctl_if vif);
    this.vif = vif;
  endfunction

  function void drive_idle();
    vif.psel = 1'b0;
    vif.penable = 1'b0;
    vif.pwrite = 1'b0;
    vif.paddr = '0;
    vif.pwdata = '0;
    vif.pstrb = '0;
    vif.pprot = '0;
  endfunction

  task claim(bit reservation = 0);
    while (busy || (reserved && !reservation)) begin
      @(negedge vif.clk);
    end
    busy = 1;
  endtask

  // called at a falling edge, it drives the setup phase at once and returns
  // with the bus idle; aborted is set when reset cuts the access short
  task transfer(bit write, bit [11:0] addr, bit [31:0] wdata, bit [3:0] strb,
                output bit [31:0] rdata, output bit error, output bit aborted);
    int waited;
    rdata = '0;
    error = 0;
    aborted = 0;
    vif.psel = 1'b1;
    vif.penable = 1'b0;
    vif.pwrite = write;
    vif.paddr = addr;
    vif.pwdata = write ? wdata : '0;
    vif.pstrb = write ? strb : '0;
    vif.pprot = 3'(accesses);
    @(negedge vif.clk);
    vif.penable = 1'b1;
    waited = 0;
    forever begin
      #(SAMPLE_DELAY);
      if (vif.rst_n !== 1'b1) begin
        aborted = 1;
        break;
      end
      if (vif.pready === 1'b1) begin
        rdata = vif.prdata;
        error = vif.pslverr === 1'b1;
        if ($isunknown(vif.pslverr) || (!write && $isunknown(vif.prdata))) begin
          tb_report::error($sformatf("apb read of 0x%03h returned unknown bits", addr));
        end
        break;
      end
      waited++;
      if (waited > max_wait) begin
        tb_report::error($sformatf("apb access to 0x%03h got no PREADY in %0d cycles", addr,
                                   max_wait));
        aborted = 1;
        break;
      end
      @(negedge vif.clk);
    end
    @(negedge vif.clk);
    drive_idle();
    accesses++;
  endtask

  task access(bit write, bit [11:0] addr, bit [31:0] wdata, bit [3:0] strb,
              output bit [31:0] rdata, output bit error);
    bit aborted;
    claim();
    @(negedge vif.clk);
    if (vif.rst_n !== 1'b1) begin
      rdata = '0;
      error = 1;
    end else begin
      transfer(write, addr, wdata, strb, rdata, error, aborted);
      error |= aborted;
    end
    busy = 0;
  endtask

  task write(bit [11:0] addr, bit [31:0] data, output bit error, input bit [3:0] strb = 4'hf);
    bit [31:0] unused;
    access(1, addr, data, strb, unused, error);
  endtask

  task read(bit [11:0] addr, output bit [31:0] data, output bit error);
    access(0, addr, '0, 4'h0, data, error);
  endtask

  // starts the setup phase in the first cycle after reset ends
  task access_after_reset(bit write, bit [11:0] addr, bit [31:0] wdata,
                          output bit [31:0] rdata, output bit error);
    bit aborted;

    // Reserve the bus before reset and take it during reset. Other accesses,
    // each cut short by the reset, could otherwise hold it until reset ends.
    reserved = 1;
    while (vif.rst_n !== 1'b0) begin
      @(negedge vif.clk);
    end
    claim(1);
    reserved = 0;
    if (vif.rst_n === 1'b1) begin
      tb_report::error($sformatf("apb access to 0x%03h: bus not free before reset ended", addr));
      rdata = '0;
      error = 1;
      busy = 0;
      return;
    end

    while (vif.rst_n !== 1'b1) begin
      @(negedge vif.clk);
    end
    transfer(write, addr, wdata, 4'hf, rdata, error, aborted);
    if (aborted) begin
      tb_report::error($sformatf("apb access to 0x%03h after reset did not complete", addr));
    end
    busy = 0;
  endtask
endclass
