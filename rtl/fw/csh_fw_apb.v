// ============================================================================
// csh_fw_apb.v
// APB slave front end of the firmware registers
// ============================================================================

module csh_fw_apb (
  clk,
  rst_n,
  apb_psel,
  apb_penable,
  apb_pwrite,
  apb_paddr,
  apb_pwdata,
  apb_pready,
  apb_prdata,
  apb_pslverr,
  fw_bus_acc,
  fw_bus_write,
  fw_bus_addr,
  fw_bus_wdata,
  fw_bus_wr,
  fw_bus_hold,
  fw_bus_rdata
);

  `include "csh_params.vh"

  input wire clk;
  input wire rst_n;

  input wire apb_psel;
  input wire apb_penable;
  input wire apb_pwrite;
  input wire [CSH_APB_AW-1:0] apb_paddr;
  input wire [CSH_REG_W-1:0] apb_pwdata;
  output wire apb_pready;
  output wire [CSH_REG_W-1:0] apb_prdata;
  output wire apb_pslverr;

  output wire fw_bus_acc;
  output wire fw_bus_write;
  output wire [CSH_APB_AW-1:2] fw_bus_addr;
  output wire [CSH_REG_W-1:0] fw_bus_wdata;
  output wire fw_bus_wr;
  input wire fw_bus_hold;
  input wire [CSH_REG_W-1:0] fw_bus_rdata;

  reg                 fw_apb_ready_q;
  reg [CSH_REG_W-1:0] fw_apb_rdata_q;

  // ----------------------------------------------------------------------------
  // Access phase
  // ----------------------------------------------------------------------------
  // A write takes effect in the cycle PREADY is set up, one cycle before the
  // master sees it, so the next access already reads the new value.
  assign fw_bus_acc   = apb_psel && apb_penable && !fw_apb_ready_q;
  assign fw_bus_write = apb_pwrite;
  assign fw_bus_addr  = apb_paddr[CSH_APB_AW-1:2];
  assign fw_bus_wdata = apb_pwdata;

  wire fw_bus_go = fw_bus_acc && !fw_bus_hold;

  assign fw_bus_wr = fw_bus_go && apb_pwrite;

  // ----------------------------------------------------------------------------
  // Response
  // ----------------------------------------------------------------------------
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      fw_apb_ready_q <= 1'b0;
      fw_apb_rdata_q <= {CSH_REG_W{1'b0}};
    end else begin
      fw_apb_ready_q <= fw_bus_go;
      if (fw_bus_go && !apb_pwrite) begin
        fw_apb_rdata_q <= fw_bus_rdata;
      end else begin
        fw_apb_rdata_q <= {CSH_REG_W{1'b0}};
      end
    end
  end

  assign apb_pready  = fw_apb_ready_q;
  assign apb_prdata  = fw_apb_rdata_q;
  assign apb_pslverr = 1'b0;

endmodule
