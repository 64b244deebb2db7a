// APB4 requester model

module ks_tb_apb
  import ks_pkg::*;
(
    input  logic                clk_i,
    input  logic                rst_ni,
    output logic                psel_o,
    output logic                penable_o,
    output logic                pwrite_o,
    output logic [ApbAddrW-1:0] paddr_o,
    output logic [        31:0] pwdata_o,
    output logic [         3:0] pstrb_o,
    output logic [         2:0] pprot_o,
    input  logic                pready_i,
    input  logic [        31:0] prdata_i,
    input  logic                pslverr_i
);

  localparam int unsigned TimeoutCycles = 2000;

  typedef enum int {
    ApbIdle,
    ApbWait,
    ApbSetup,
    ApbAccess
  } apb_state_e;

  int unsigned idle_max = 3;
  int unsigned accesses = 0;

  // One request at a time, handed over by the access task
  bit req_valid = 0;
  bit req_write;
  logic [ApbAddrW-1:0] req_addr;
  logic [31:0] req_data;
  bit rsp_valid = 0;
  logic [31:0] rsp_rdata;
  bit rsp_slverr;
  bit rsp_aborted;

  apb_state_e state = ApbIdle;
  int unsigned idle_left;
  int unsigned waits;
  logic rst_seen;

  initial begin
    psel_o = 0;
    penable_o = 0;
    pwrite_o = 0;
    paddr_o = '0;
    pwdata_o = '0;
    pstrb_o = '0;
    pprot_o = '0;
  end

  // Run one transfer; aborted is set when a reset cuts it short
  task automatic access (input bit write, input logic [ApbAddrW-1:0] addr, input logic [31:0] wdata,
                         output logic [31:0] rdata, output bit slverr, output bit aborted);
    wait (!req_valid && !rsp_valid);
    req_write = write;
    req_addr  = addr;
    req_data  = wdata;
    req_valid = 1;
    wait (rsp_valid);
    rdata = rsp_rdata;
    slverr = rsp_slverr;
    aborted = rsp_aborted;
    rsp_valid = 0;
  endtask

  // Drive the pins from one process
  always @(posedge clk_i) begin
    rst_seen <= rst_ni;
    case (state)
      ApbIdle: begin
        if (req_valid) begin
          idle_left = $urandom_range(idle_max, 0);
          state = ApbWait;
        end
      end
      default: ;
    endcase
    case (state)
      ApbWait: begin
        if (idle_left == 0) begin
          psel_o <= 1;
          penable_o <= 0;
          pwrite_o <= req_write;
          paddr_o <= req_addr;
          pwdata_o <= req_write ? req_data : 32'($urandom());
          pstrb_o <= req_write ? 4'($urandom()) : 4'h0;
          pprot_o <= 3'($urandom());
          state = ApbSetup;
        end else begin
          idle_left--;
        end
      end
      ApbSetup: begin
        penable_o <= 1;
        waits = 0;
        state = ApbAccess;
      end
      ApbAccess: begin
        if (rst_seen && !rst_ni) begin
          // Reset cut the transfer short
          rsp_aborted = 1;
          rsp_slverr  = 0;
          rsp_rdata   = '0;
        end else if (pready_i) begin
          if (waits == 0) begin
            ks_tb_pkg::fail($sformatf("apb: pready without a wait state at address 0x%03x", req_addr
                            ));
          end
          rsp_aborted = 0;
          rsp_slverr  = pslverr_i;
          rsp_rdata   = prdata_i;
        end else if (waits >= TimeoutCycles) begin
          ks_tb_pkg::fail($sformatf(
                          "apb: no pready for %0d cycles at address 0x%03x", waits, req_addr));
          rsp_aborted = 1;
          rsp_slverr  = 0;
          rsp_rdata   = '0;
        end else begin
          waits++;
        end
        if ((rst_seen && !rst_ni) || pready_i || waits >= TimeoutCycles) begin
          psel_o <= 0;
          penable_o <= 0;
          accesses++;
          req_valid = 0;
          rsp_valid = 1;
          state = ApbIdle;
        end
      end
      default: ;
    endcase
  end

endmodule
