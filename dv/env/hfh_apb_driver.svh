class hfh_apb_driver;
  virtual hfh_top_if vif;
  semaphore          bus;
  int unsigned       wait_limit = 2000;  // cycles of PREADY low before an error
  int unsigned       transfers;
  int unsigned       max_wait;
  bit                active;  // from a setup phase to the end of its transfer
  event              access_phase;  // first access cycle driven, a write takes effect at its end

  function new(virtual hfh_top_if vif);
    this.vif = vif;
    bus = new(1);
  endfunction

  function void idle();
    vif.apb_hfh_psel = 1'b0;
    vif.apb_hfh_penable = 1'b0;
    vif.apb_hfh_pwrite = 1'b0;
    vif.apb_hfh_paddr = '0;
    vif.apb_hfh_pwdata = '0;
  endfunction

  // The setup phase is driven at the next falling edge. A transfer returns as
  // soon as its completing edge is known, so a following call gets its setup
  // phase in the very next cycle; otherwise the bus goes idle at that edge.
  task automatic transfer(input bit write, input bit [APB_ADDR_W-1:0] address,
                          input bit [APB_DATA_W-1:0] wdata,
                          output bit [APB_DATA_W-1:0] rdata, output bit slverr);
    int unsigned waits;
    bus.get(1);

    // SETUP
    @(negedge vif.clk);
    active = 1'b1;
    vif.apb_hfh_psel = 1'b1;
    vif.apb_hfh_penable = 1'b0;
    vif.apb_hfh_pwrite = write;
    vif.apb_hfh_paddr = address;
    vif.apb_hfh_pwdata = write ? wdata : '0;

    // ACCESS
    @(negedge vif.clk);
    vif.apb_hfh_penable = 1'b1;
    ->access_phase;
    waits = 0;
    forever begin
      #1;
      if (vif.rst_n === 1'b0) begin
        if (vif.hfh_apb_pready !== 1'b0)
          hfh_log::error($sformatf("APB pready is %b during rst_n", vif.hfh_apb_pready));
      end else if (vif.hfh_apb_pready === 1'b1) begin
        break;
      end else if (vif.hfh_apb_pready !== 1'b0) begin
        hfh_log::error($sformatf("APB pready is %b at address 0x%04x", vif.hfh_apb_pready,
                                 address));
      end
      waits++;
      if (waits > wait_limit) begin
        hfh_log::error($sformatf("APB access to 0x%04x waits over %0d cycles", address,
                                 wait_limit));
        break;
      end
      @(negedge vif.clk);
    end
    rdata = vif.hfh_apb_prdata;
    slverr = vif.hfh_apb_pslverr;
    if (!write && $isunknown(vif.hfh_apb_prdata))
      hfh_log::error($sformatf("APB read of 0x%04x returns X (%h)", address, vif.hfh_apb_prdata));
    if (waits > max_wait) max_wait = waits;
    transfers++;

    // A call from a thread that wakes on the next falling edge drives its
    // setup only at the edge after, so the bus idles at that edge unless a
    // setup phase is driven there, in whichever order the two run.
    active = 1'b0;
    bus.put(1);
    fork
      begin
        @(negedge vif.clk);
        if (!active) idle();
      end
    join_none
  endtask

  task automatic write(input bit [APB_ADDR_W-1:0] address, input bit [APB_DATA_W-1:0] data,
                       input bit expect_error = 1'b0);
    bit [APB_DATA_W-1:0] unused;
    bit slverr;
    transfer(1'b1, address, data, unused, slverr);
    if (slverr != expect_error)
      hfh_log::error($sformatf("APB write 0x%08x to 0x%04x: PSLVERR %0d, expected %0d", data,
                               address, slverr, expect_error));
  endtask

  task automatic read(input bit [APB_ADDR_W-1:0] address, output bit [APB_DATA_W-1:0] data,
                      input bit expect_error = 1'b0);
    bit slverr;
    transfer(1'b0, address, '0, data, slverr);
    if (slverr != expect_error)
      hfh_log::error($sformatf("APB read of 0x%04x: PSLVERR %0d, expected %0d", address, slverr,
                               expect_error));
  endtask
endclass
