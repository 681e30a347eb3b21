// APB crossing assertions

module lmc_apb_cdc_checker (
  input logic        pclk,
  input logic        preset_n,
  input logic        clk,
  input logic        rst_n,
  input logic        apb_psel,
  input logic        apb_penable,
  input logic        apb_pwrite,
  input logic [11:0] apb_paddr,
  input logic [31:0] apb_pwdata,
  input logic [31:0] apb_prdata,
  input logic        apb_pready,
  input logic        apb_pslverr,
  input logic        cdc_regs_req,
  input logic        cdc_regs_write,
  input logic [11:0] cdc_regs_addr,
  input logic [31:0] cdc_regs_wdata,
  input logic        regs_cdc_ack,
  input logic [31:0] regs_cdc_rdata,
  input logic        regs_cdc_error,
  input logic        apb_core_req_q,
  input logic        apb_launch,
  input logic        core_apb_alive,
  input logic        core_apb_armed,
  input logic        regs_apb_ack,
  input logic        core_armed_q
);

  // Master side of the APB protocol
  a_apb_setup: assert property (@(posedge pclk) disable iff (!preset_n)
                                apb_psel && !apb_penable |=> apb_psel && apb_penable);
  a_apb_hold: assert property (@(posedge pclk) disable iff (!preset_n)
                               apb_psel && apb_penable && !apb_pready
                               |=> apb_psel && apb_penable && $stable({apb_pwrite, apb_paddr, apb_pwdata}));

  // Slave completion
  a_ready_access: assert property (@(posedge pclk) disable iff (!preset_n) apb_pready |-> apb_psel && apb_penable);
  a_error_ready: assert property (@(posedge pclk) disable iff (!preset_n) apb_pslverr |-> apb_pready);
  a_rdata_zero: assert property (@(posedge pclk) disable iff (!preset_n)
                                 !apb_pready || apb_pwrite || apb_pslverr |-> apb_prdata == '0);
  a_ready_once: assert property (@(posedge pclk) disable iff (!preset_n)
                                 apb_pready && apb_penable |=> !apb_pready);

  // Quiet outputs during an APB reset, from the second edge of the run,
  // because a run can start in reset with no reset edge and flops take their
  // reset value at the first clock edge
  bit pclk_seen = 1'b0;

  always @(posedge pclk) begin
    pclk_seen <= 1'b1;
  end

  a_reset_quiet: assert property (@(posedge pclk) pclk_seen && !preset_n
                                  |-> !apb_pready && !apb_pslverr && apb_prdata == '0);

  // Four-phase order on the APB side
  a_launch_idle: assert property (@(posedge pclk) disable iff (!preset_n)
                                  apb_launch |-> !apb_core_req_q && !regs_apb_ack && core_apb_alive
                                                 && core_apb_armed);
  a_req_hold: assert property (@(posedge pclk) disable iff (!preset_n)
                               apb_core_req_q && !regs_apb_ack && core_apb_alive |=> apb_core_req_q);
  a_payload_stable: assert property (@(posedge pclk) disable iff (!preset_n)
                                     !apb_launch |=> $stable({cdc_regs_write, cdc_regs_addr, cdc_regs_wdata}));

  // No launch while the core is in reset
  a_no_launch_in_reset: assert property (@(posedge pclk) disable iff (!preset_n) !rst_n |-> !apb_launch);

  // Four-phase order on the core side
  a_core_req_hold: assert property (@(posedge clk) disable iff (!rst_n)
                                    cdc_regs_req && !regs_cdc_ack |=> cdc_regs_req);
  a_core_req_rise: assert property (@(posedge clk) disable iff (!rst_n)
                                    !cdc_regs_req ##1 cdc_regs_req |-> !$past(regs_cdc_ack) && $past(core_armed_q));
  a_ack_hold: assert property (@(posedge clk) disable iff (!rst_n)
                               regs_cdc_ack && cdc_regs_req |=> regs_cdc_ack);
  a_ack_fall: assert property (@(posedge clk) disable iff (!rst_n)
                               !regs_cdc_ack && !cdc_regs_req |=> !regs_cdc_ack);
  a_core_payload: assert property (@(posedge clk) disable iff (!rst_n)
                                   cdc_regs_req ##1 cdc_regs_req
                                   |-> $stable({cdc_regs_write, cdc_regs_addr, cdc_regs_wdata}));
  a_response_stable: assert property (@(posedge clk) disable iff (!rst_n)
                                      regs_cdc_ack ##1 regs_cdc_ack |-> $stable({regs_cdc_rdata, regs_cdc_error}));

endmodule

bind lmc_apb_cdc lmc_apb_cdc_checker u_checker (.*);
