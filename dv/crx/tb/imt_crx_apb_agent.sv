// APB3 driver and monitor

class imt_crx_apb_request;
  bit        write;
  bit [11:0] address;
  bit [31:0] data;
  bit        check_read;
  bit        done;
  int        done_cycle;
  bit [31:0] read_data;
  bit        error;
endclass

class imt_crx_apb_agent;
  virtual imt_crx_if  vif;
  imt_crx_apb_request queue[$];
  imt_crx_apb_request active;
  int                 phase;
  int                 writes_done;
  int                 reads_done;
  int                 errors_seen;

  function new(virtual imt_crx_if vif);
    this.vif = vif;
  endfunction

  function imt_crx_apb_request post(bit write, bit [11:0] address, bit [31:0] data, bit check_read = 0);
    imt_crx_apb_request r;
    r = new();
    r.write = write;
    r.address = address;
    r.data = data;
    r.check_read = check_read;
    queue.push_back(r);
    return r;
  endfunction

  function bit idle();
    return active == null && queue.size() == 0;
  endfunction

  task write(bit [11:0] address, bit [31:0] data);
    imt_crx_apb_request r;
    r = post(1, address, data);
    wait (r.done);
  endtask

  task read(bit [11:0] address, output bit [31:0] data, input bit check = 0);
    imt_crx_apb_request r;
    r = post(0, address, 0, check);
    wait (r.done);
    data = r.read_data;
  endtask

  // Finish the access phase seen at this edge
  function imt_crx_apb_request observe(int cycle);
    imt_crx_apb_request r;
    if (active == null || phase != 2) return null;
    if (!(vif.mon.psel && vif.mon.penable && vif.mon.pready)) return null;
    active.read_data = vif.mon.prdata;
    active.error = vif.mon.pslverr;
    active.done_cycle = cycle;
    if (active.write) writes_done++;
    else reads_done++;
    if (active.error) errors_seen++;
    r = active;
    active.done = 1;
    active = null;
    phase = 0;
    return r;
  endfunction

  // Drive the bus for the next cycle
  function void drive();
    if (phase == 1) begin
      vif.penable = 1;
      phase = 2;
      return;
    end
    if (phase == 2) return;
    if (queue.size() > 0) begin
      active = queue.pop_front();
      vif.psel = 1;
      vif.penable = 0;
      vif.pwrite = active.write;
      vif.paddr = active.address;
      vif.pwdata = active.write ? active.data : $urandom;
      phase = 1;
      return;
    end
    vif.psel = 0;
    vif.penable = 0;
    vif.pwrite = $urandom_range(0, 1);
    vif.paddr = $urandom;
    vif.pwdata = $urandom;
  endfunction
endclass
