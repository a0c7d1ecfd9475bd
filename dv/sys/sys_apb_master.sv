module sys_apb_master
  import sys_pkg::*;
#(
  parameter int unsigned Adapter = 0
) (
  input logic clk_i,
  input logic rst_ni,
  output logic psel_o,
  output logic penable_o,
  output logic pwrite_o,
  output logic [15:0] paddr_o,
  output logic [31:0] pwdata_o,
  output logic [3:0] pstrb_o,
  output logic [2:0] pprot_o,
  input logic pready_i,
  input logic [31:0] prdata_i,
  input logic pslverr_i
);

  typedef enum int {
    Idle,
    Setup,
    Access
  } state_e;

  state_e state;
  sys_apb_req req;

  initial begin
    psel_o = 1'b0;
    penable_o = 1'b0;
    pwrite_o = 1'b0;
    paddr_o = '0;
    pwdata_o = '0;
    pstrb_o = '0;
    pprot_o = '0;
    state = Idle;
  end

  // The master runs in the cycle reset is released, so an access can start in the
  // first cycle after reset.
  always @(posedge clk_i) begin
    if (!rst_ni && env.release_at[Adapter] != env.now) begin
      if (req != null) begin
        req.aborted = 1'b1;
        req.done = 1'b1;
        req = null;
      end
      state = Idle;
      psel_o <= 1'b0;
      penable_o <= 1'b0;
    end else begin
      case (state)
        Setup: begin
          penable_o <= 1'b1;
          state = Access;
        end
        Access: begin
          if ($isunknown(pready_i)) env.fail($sformatf("adapter %0d pready unknown", Adapter));
          if (pready_i !== 1'b1) begin
            env.fail($sformatf("adapter %0d APB access to %04h took a wait state", Adapter, req.addr));
          end else begin
            req.rdata = prdata_i;
            req.slverr = pslverr_i;
            req.done = 1'b1;
            req = null;
            state = Idle;
          end
        end
        default: ;
      endcase
      if (state == Idle) begin
        if (env.apb_q[Adapter].size() > 0) begin
          req = env.apb_q[Adapter].pop_front();
          req.started = env.now;
          psel_o <= 1'b1;
          penable_o <= 1'b0;
          pwrite_o <= req.write;
          paddr_o <= req.addr;
          pwdata_o <= req.write ? req.wdata : 32'($urandom);
          pstrb_o <= req.write ? 4'hF : 4'h0;
          pprot_o <= 3'b000;
          state = Setup;
        end else begin
          psel_o <= 1'b0;
          penable_o <= 1'b0;
        end
      end
    end
  end

endmodule
