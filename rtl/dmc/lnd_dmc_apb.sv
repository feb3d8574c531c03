// DRAM controller APB bridge

module lnd_dmc_apb
  import lnd_dmc_pkg::*;
(
    input  logic                               aclk,
    input  logic                               rst_n,
    input  logic                               core_up,
    input  logic                               core_in_reset,
    // APB slave
    input  logic                               psel,
    input  logic                               penable,
    input  logic                               pwrite,
    input  logic [           ApbAddrWidth-1:0] paddr,
    input  logic [           ApbDataWidth-1:0] pwdata,
    output logic [           ApbDataWidth-1:0] prdata,
    output logic                               pready,
    output logic                               pslverr,
    // Register crossing
    output logic                               apb_regs_req_valid,
    output logic [ApbAddrWidth+ApbDataWidth:0] apb_regs_req,
    input  logic                               apb_regs_req_busy,
    input  logic                               regs_apb_rsp_valid,
    input  logic [             ApbDataWidth:0] regs_apb_rsp,
    // CONFIG mirror for the ports
    output logic [                        8:0] apb_port_window_base,
    output logic                               apb_port_row17,
    output logic                               apb_port_cfg_valid
);

  // CONFIG fields
  localparam int ConfigRow17Bit = 12;

  typedef enum logic [1:0] {
    BridgeIdle,
    BridgeAccess,
    BridgeFetch,
    BridgeDone
  } bridge_state_t;

  typedef struct packed {
    logic                    write;
    logic [ApbAddrWidth-1:0] addr;
    logic [ApbDataWidth-1:0] data;
  } reg_req_t;

  typedef struct packed {
    logic                    slverr;
    logic [ApbDataWidth-1:0] data;
  } reg_rsp_t;

  bridge_state_t state_q;
  logic [ApbDataWidth-1:0] prdata_q;
  logic pslverr_q;
  logic [8:0] window_base_q;
  logic row17_q;
  logic cfg_valid_q;
  logic config_write_q;

  logic access;
  logic start_fetch;
  logic start_access;
  reg_req_t req;
  reg_rsp_t rsp;

  assign access = psel && penable;
  assign rsp = reg_rsp_t'(regs_apb_rsp);

  // Read CONFIG on its own when the mirror is stale, ahead of a waiting access
  assign start_fetch = (state_q == BridgeIdle) && core_up && !cfg_valid_q && !apb_regs_req_busy;
  assign start_access = (state_q == BridgeIdle) && access && core_up && !start_fetch &&
      !apb_regs_req_busy;

  always_comb begin
    req = '{write: pwrite, addr: paddr, data: pwdata};
    if (start_fetch) begin
      req = '{write: 1'b0, addr: RegConfig, data: '0};
    end
  end

  assign apb_regs_req_valid = start_fetch || start_access;
  assign apb_regs_req = req;

  // Access sequence
  always_ff @(posedge aclk or negedge rst_n) begin
    if (!rst_n) begin
      state_q        <= BridgeIdle;
      prdata_q       <= '0;
      pslverr_q      <= 1'b0;
      config_write_q <= 1'b0;
    end else begin
      case (state_q)
        BridgeIdle: begin
          if (access && !core_up && core_in_reset) begin
            state_q   <= BridgeDone;
            prdata_q  <= '0;
            pslverr_q <= 1'b1;
          end else if (start_fetch) begin
            state_q <= BridgeFetch;
          end else if (start_access) begin
            state_q        <= BridgeAccess;
            config_write_q <= pwrite && (paddr == RegConfig);
          end
        end
        BridgeAccess: begin
          if (regs_apb_rsp_valid) begin
            state_q   <= BridgeDone;
            prdata_q  <= rsp.data;
            pslverr_q <= rsp.slverr;
          end else if (!core_up) begin
            state_q   <= BridgeDone;
            prdata_q  <= '0;
            pslverr_q <= 1'b1;
          end
        end
        BridgeFetch: begin
          if (regs_apb_rsp_valid || !core_up) begin
            state_q <= BridgeIdle;
          end
        end
        BridgeDone: begin
          state_q <= BridgeIdle;
        end
        default: begin
          state_q <= BridgeIdle;
        end
      endcase
    end
  end

  assign pready  = (state_q == BridgeDone);
  assign prdata  = prdata_q;
  assign pslverr = pslverr_q;

  // CONFIG mirror: a successful write of CONFIG or the bridge's own read
  always_ff @(posedge aclk or negedge rst_n) begin
    if (!rst_n) begin
      window_base_q <= '0;
      row17_q       <= 1'b0;
      cfg_valid_q   <= 1'b0;
    end else begin
      if (!core_up) begin
        cfg_valid_q <= 1'b0;
      end else if ((state_q == BridgeFetch) && regs_apb_rsp_valid && !rsp.slverr) begin
        cfg_valid_q <= 1'b1;
      end
      if (regs_apb_rsp_valid && !rsp.slverr &&
          ((state_q == BridgeFetch) || ((state_q == BridgeAccess) && config_write_q))) begin
        window_base_q <= (state_q == BridgeFetch) ? rsp.data[8:0] : pwdata[8:0];
        row17_q <= (state_q == BridgeFetch) ? rsp.data[ConfigRow17Bit] : pwdata[ConfigRow17Bit];
      end
    end
  end

  assign apb_port_window_base = window_base_q;
  assign apb_port_row17 = row17_q;
  assign apb_port_cfg_valid = cfg_valid_q;

endmodule
