module kmc_apb_driver (
`include "kmc_apb_master_ports.svh"
);

  localparam int MAX_WAIT = 16;

  typedef struct {
    bit        write;
    bit [11:0] addr;
    bit [31:0] data;
    bit [3:0]  strobe;
  } request_t;

  request_t  requests[$];
  int        issued;
  int        completed;
  bit [31:0] reply_data;
  bit        reply_error;

  int        accesses;
  int        errors;
  int        gap;  // idle cycles between transfers, random 0 or 1 when negative
  bit        trace;

  assign pprot = 3'b000;

  // BUS PROCESS
  // Only this process drives the bus. It changes the signals at the falling
  // edge, so a request made at a rising edge is in its setup phase in the
  // cycle that follows, and a request waiting when a transfer ends follows
  // it back to back.
  initial begin
    request_t current;
    int waited;
    int idle;
    if (!$value$plusargs("apb_gap=%d", gap)) gap = -1;
    trace   = $test$plusargs("apb_trace");
    psel    = 1'b0;
    penable = 1'b0;
    pwrite  = 1'b0;
    paddr   = '0;
    pwdata  = '0;
    pstrb   = '0;
    forever begin
      @(negedge clk);
      if (requests.size() == 0) begin
        psel    = 1'b0;
        penable = 1'b0;
        continue;
      end
      current = requests.pop_front();
      psel    = 1'b1;
      penable = 1'b0;
      pwrite  = current.write;
      paddr   = current.addr;
      pwdata  = current.write ? current.data : 32'h0;
      pstrb   = current.write ? current.strobe : 4'h0;
      @(negedge clk);
      penable = 1'b1;
      waited  = 0;
      do begin
        @(posedge clk);
        waited++;
        if (waited > MAX_WAIT)
          $fatal(1, "TEST FAILED: APB access to 0x%03x not answered", current.addr);
      end while (!pready);
      if (waited > 2) begin
        errors++;
        $display("[%0t] APB ERROR access to 0x%03x took %0d cycles in the access phase", $time,
                 current.addr, waited);
      end
      if (trace)
        $display("[%0t] APB %s 0x%03x data 0x%08x%s after %0d access cycles", $time,
                 current.write ? "write" : "read", current.addr,
                 current.write ? current.data : prdata, pslverr ? " PSLVERR" : "", waited);
      reply_data = prdata;
      reply_error = pslverr;
      accesses++;
      completed++;
      idle = gap >= 0 ? gap : int'(kmc_axi_pkg::txn_rand() % 2);
      if (idle > 0) begin
        @(negedge clk);
        psel    = 1'b0;
        penable = 1'b0;
        repeat (idle - 1) @(negedge clk);
      end
    end
  end

  // REQUESTS
  task automatic access(input bit write, input bit [11:0] addr, input bit [31:0] data,
                        input bit [3:0] strobe, output bit [31:0] rdata, output bit error);
    request_t request;
    int ticket;
    request.write = write;
    request.addr = addr;
    request.data = data;
    request.strobe = strobe;
    requests.push_back(request);
    ticket = ++issued;
    wait (completed >= ticket);
    rdata = reply_data;
    error = reply_error;
  endtask

  task automatic write(input bit [11:0] addr, input bit [31:0] data, output bit error);
    bit [31:0] unused;
    access(1'b1, addr, data, 4'hF, unused, error);
  endtask

  task automatic read(input bit [11:0] addr, output bit [31:0] data, output bit error);
    access(1'b0, addr, 32'h0, 4'h0, data, error);
  endtask

endmodule
