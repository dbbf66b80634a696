// APB4 driver

class l1c_apb_txn;
  bit write;
  int addr;
  int data;
  int strb = 4'hF;
  string origin = "";
  bit check_counter = 0;

  // Model prediction of a read, taken at its setup edge
  bit predicted = 0;
  bit data_known = 0;
  int model_data = 0;
  bit model_slverr = 0;
  int model_counter = -1;

  // PWDATA of a read changed after its first access cycle
  bit wdata_changed = 0;

  // Response
  longint setup_edge;
  longint done_edge;
  int rdata;
  bit slverr;

  function new(bit write, int addr, int data, string origin);
    this.write  = write;
    this.addr   = addr;
    this.data   = data;
    this.origin = origin;
  endfunction
endclass

class l1c_apb_driver;
  l1c_apb_txn queue_q[$];
  l1c_apb_txn done_q[$];
  l1c_apb_txn current;
  int access_edges;

  // Port values for the next edge
  bit psel;
  bit penable;
  bit pwrite;
  bit [15:0] paddr;
  bit [31:0] pwdata;
  bit [3:0] pstrb;

  // New PWDATA on every cycle of a read, which only a write must hold
  l1c_rng read_data_rng;

  // Results
  int transfers = 0;
  int reads_varied = 0;
  int protocol_errors = 0;
  int idle_ready_warnings = 0;

  function void push(l1c_apb_txn txn);
    queue_q.push_back(txn);
  endfunction

  function void vary_read_data(longint seed);
    read_data_rng = new(seed);
  endfunction

  // Draw the PWDATA of a read for the next edge, noting a change within the access phase
  function void next_read_data();
    if (read_data_rng == null || current == null || current.write) return;
    pwdata = 32'(read_data_rng.next());
    if (!penable || current.wdata_changed) return;
    current.wdata_changed = 1;
    reads_varied++;
  endfunction

  function bit idle();
    return current == null && queue_q.size() == 0;
  endfunction

  function void flush();
    queue_q.delete();
    current = null;
    psel = 0;
    penable = 0;
  endfunction

  // Read whose setup phase is sampled at edge e, if any
  function l1c_apb_txn setup_at(longint e);
    if (current != null && current.setup_edge == e && !current.write) return current;
    return null;
  endfunction

  // Sample edge e
  function void sample (longint e, bit pready, bit [31:0] prdata, bit pslverr);
    if (current != null && psel && penable) begin
      access_edges++;
      if (pready) begin
        if (access_edges != 3) begin
          protocol_errors++;
          $display("[apb] ERROR edge %0d: pready_o in access cycle %0d of addr 0x%04x, expected 3",
                   e, access_edges, current.addr);
        end
        current.done_edge = e;
        current.rdata = prdata;
        current.slverr = pslverr;
        done_q.push_back(current);
        transfers++;
        current = null;
      end else if (access_edges > 16) begin
        protocol_errors++;
        $display("[apb] ERROR edge %0d: no pready_o after 16 access cycles, addr 0x%04x", e,
                 current.addr);
        current = null;
      end
    end else if (pready && !(psel && penable)) begin
      if (idle_ready_warnings++ < 5)
        $display("[apb] note edge %0d: pready_o set outside an access phase", e);
    end
  endfunction

  // Set up the port values of edge e + 1
  function void drive(longint e);
    if (current != null && psel && !penable) begin
      next_read_data();
      penable = 1;
      return;
    end
    if (current != null) begin
      next_read_data();
      return;
    end
    psel = 0;
    penable = 0;
    if (queue_q.size() == 0) return;
    current = queue_q.pop_front();
    current.setup_edge = e + 1;
    access_edges = 0;
    psel = 1;
    pwrite = current.write;
    paddr = 16'(current.addr);
    pwdata = current.write ? 32'(current.data) : 32'h0;
    pstrb = current.write ? 4'(current.strb) : 4'h0;
    next_read_data();
  endfunction
endclass
