// APB4 master for register programming
module rhm_tb_apb
  import rhm_cfg_pkg::*;
  import rhm_tb_pkg::*;
(
  input logic clk_i,

  output logic                    psel_o,
  output logic                    penable_o,
  output logic                    pwrite_o,
  output logic [  APB_ADDR_W-1:0] paddr_o,
  output logic [  APB_DATA_W-1:0] pwdata_o,
  output logic [APB_DATA_W/8-1:0] pstrb_o,
  output logic [             2:0] pprot_o,
  input  logic                    pready_i,
  input  logic [  APB_DATA_W-1:0] prdata_i,
  input  logic                    pslverr_i
);

  localparam int unsigned WAIT_LIMIT = 64;

  typedef struct packed {
    logic                    write;
    logic [APB_ADDR_W-1:0]   addr;
    logic [APB_DATA_W-1:0]   wdata;
    logic [APB_DATA_W/8-1:0] strb;
    logic [2:0]              prot;
  } request_t;

  typedef struct packed {
    logic [APB_DATA_W-1:0] rdata;
    logic                  slverr;
  } response_t;

  // One process drives the bus for every caller of access(). Verilator
  // inlines the task at each of its calls, and a nonblocking assignment in
  // the task gave every copy its own commit code, which every clock edge then
  // paid for. The caller still waits for the setup edge and draws the random
  // fields, so that the random sequence stays as it was.
  semaphore bus = new(1);
  mailbox #(request_t) requests = new();
  mailbox #(response_t) responses = new();

  initial begin
    psel_o = 1'b0;
    penable_o = 1'b0;
    pwrite_o = 1'b0;
    paddr_o = '0;
    pwdata_o = '0;
    pstrb_o = '0;
    pprot_o = '0;
  end

  initial begin
    request_t request;
    response_t response;
    int unsigned waits;
    forever begin
      requests.get(request);
      psel_o <= 1'b1;
      penable_o <= 1'b0;
      pwrite_o <= request.write;
      paddr_o <= request.addr;
      pwdata_o <= request.wdata;
      pstrb_o <= request.strb;
      pprot_o <= request.prot;
      @(posedge clk_i);

      penable_o <= 1'b1;
      waits = 0;
      do begin
        @(posedge clk_i);
        waits++;
        if (waits > WAIT_LIMIT) begin
          fail($sformatf("APB access to %h never completed", 32'(request.addr)));
          break;
        end
      end while (!pready_i);
      response.rdata = prdata_i;
      response.slverr = pslverr_i;
      psel_o <= 1'b0;
      penable_o <= 1'b0;
      responses.put(response);
    end
  end

  task automatic access(input bit write, input int unsigned addr, input int unsigned wdata,
                        output int unsigned rdata, output bit slverr, input bit at_once = 1'b0);
    request_t request;
    response_t response;
    bus.get(1);
    if (!at_once) @(posedge clk_i);
    request.write = write;
    request.addr = APB_ADDR_W'(addr);
    request.wdata = write ? APB_DATA_W'(wdata) : APB_DATA_W'($urandom);
    request.strb = write ? '1 : '0;
    request.prot = 3'($urandom);
    requests.put(request);
    responses.get(response);
    rdata = response.rdata;
    slverr = response.slverr;
    bus.put(1);
  endtask

  task automatic write(input int unsigned addr, input int unsigned data);
    int unsigned rdata;
    bit slverr;
    access(1'b1, addr, data, rdata, slverr);
    if (slverr) fail($sformatf("APB write of %h to %h refused", data, addr));
  endtask

  task automatic write_expect_error(input int unsigned addr, input int unsigned data);
    int unsigned rdata;
    bit slverr;
    access(1'b1, addr, data, rdata, slverr);
    if (!slverr) fail($sformatf("APB write of %h to %h accepted, expected PSLVERR", data, addr));
  endtask

  task automatic read(input int unsigned addr, output int unsigned data);
    bit slverr;
    access(1'b0, addr, 0, data, slverr);
    if (slverr) fail($sformatf("APB read of %h refused", addr));
  endtask

  // A read whose setup phase is the cycle that starts at the current edge
  task automatic read_at_once(input int unsigned addr, output int unsigned data);
    bit slverr;
    access(1'b0, addr, 0, data, slverr, 1'b1);
    if (slverr) fail($sformatf("APB read of %h refused", addr));
  endtask

endmodule
