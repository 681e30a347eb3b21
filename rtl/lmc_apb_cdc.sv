// APB slave and register crossing

module lmc_apb_cdc
  import lmc_pkg::*;
(
  input logic         pclk,
  input logic         preset_n,
  input logic         clk,
  input logic         rst_n,
  input logic         apb_psel,
  input logic         apb_penable,
  input logic         apb_pwrite,
  input logic [11:0]  apb_paddr,
  input logic [31:0]  apb_pwdata,
  output logic [31:0] apb_prdata,
  output logic        apb_pready,
  output logic        apb_pslverr,
  output logic        cdc_regs_req,
  output logic        cdc_regs_write,
  output logic [11:0] cdc_regs_addr,
  output logic [31:0] cdc_regs_wdata,
  input logic         regs_cdc_ack,
  input logic [31:0]  regs_cdc_rdata,
  input logic         regs_cdc_error
);

  typedef enum logic [1:0] {
    APB_IDLE = 2'd0,
    APB_WAIT = 2'd1,
    APB_DONE = 2'd2
  } lmc_apb_state_e;

  logic           apb_pair_rst_n;
  logic           core_pair_rst_n;

  // pclk domain
  lmc_apb_state_e apb_state_q;
  logic           apb_core_req_q;
  logic           apb_write_q;
  logic [11:0]    apb_addr_q;
  logic [31:0]    apb_wdata_q;
  logic           apb_ready_q;
  logic           apb_error_q;
  logic [31:0]    apb_rdata_q;
  logic           core_apb_alive;
  logic           core_apb_armed;
  logic           regs_apb_ack;
  logic           apb_launch;
  logic           apb_refuse;
  logic           apb_finish;
  logic           apb_abort;

  // clk domain
  logic           apb_core_req;
  logic           apb_core_up;
  logic           core_armed_q;
  logic           core_req_q;

  // Reset of either side, as each clock domain sees it
  // Only the two alive and up synchronizers take the other domain's reset
  // directly. The armed synchronizer is reset from core_apb_alive, so its
  // release follows pclk when the core leaves reset.
  assign apb_pair_rst_n  = preset_n && core_apb_alive;
  assign core_pair_rst_n = rst_n && preset_n;

  // Synchronizers
  lmc_sync #(
    .WIDTH (1)
  ) u_core_alive_sync (
    .clk   (pclk),
    .rst_n (rst_n),
    .d     (1'b1),
    .q     (core_apb_alive)
  );

  lmc_sync #(
    .WIDTH (1)
  ) u_core_armed_sync (
    .clk   (pclk),
    .rst_n (apb_pair_rst_n),
    .d     (core_armed_q),
    .q     (core_apb_armed)
  );

  lmc_sync #(
    .WIDTH (1)
  ) u_ack_sync (
    .clk   (pclk),
    .rst_n (preset_n),
    .d     (regs_cdc_ack),
    .q     (regs_apb_ack)
  );

  lmc_sync #(
    .WIDTH (1)
  ) u_req_sync (
    .clk   (clk),
    .rst_n (rst_n),
    .d     (apb_core_req_q),
    .q     (apb_core_req)
  );

  lmc_sync #(
    .WIDTH (1)
  ) u_apb_up_sync (
    .clk   (clk),
    .rst_n (core_pair_rst_n),
    .d     (1'b1),
    .q     (apb_core_up)
  );

  // Transfer steps on the APB side
  assign apb_launch = apb_state_q == APB_IDLE && apb_psel && core_apb_alive && core_apb_armed && !regs_apb_ack;
  assign apb_refuse = apb_state_q == APB_IDLE && apb_psel && !core_apb_alive;
  assign apb_abort  = apb_state_q == APB_WAIT && !core_apb_alive;
  assign apb_finish = apb_state_q == APB_WAIT && core_apb_alive && regs_apb_ack;

  always_ff @(posedge pclk or negedge preset_n) begin
    if (!preset_n) begin
      apb_state_q <= APB_IDLE;
    end else begin
      unique case (apb_state_q)
        APB_IDLE: begin
          if (apb_refuse) begin
            apb_state_q <= APB_DONE;
          end else if (apb_launch) begin
            apb_state_q <= APB_WAIT;
          end
        end
        APB_WAIT: begin
          if (apb_abort || apb_finish) begin
            apb_state_q <= APB_DONE;
          end
        end
        APB_DONE: begin
          if (apb_penable || !apb_psel) begin
            apb_state_q <= APB_IDLE;
          end
        end
        default: begin
          apb_state_q <= APB_IDLE;
        end
      endcase
    end
  end

  // Request level, four-phase
  always_ff @(posedge pclk or negedge preset_n) begin
    if (!preset_n) begin
      apb_core_req_q <= 1'b0;
    end else if (apb_launch) begin
      apb_core_req_q <= 1'b1;
    end else if (apb_abort || apb_finish) begin
      apb_core_req_q <= 1'b0;
    end
  end

  // Payload without reset. An APB reset must not disturb a write that the
  // core may still sample, and a new launch waits until the core is armed.
  always_ff @(posedge pclk) begin
    if (apb_launch) begin
      apb_write_q <= apb_pwrite;
      apb_addr_q  <= apb_paddr;
      apb_wdata_q <= apb_pwdata;
    end
  end

  // Completion toward the APB master
  always_ff @(posedge pclk or negedge preset_n) begin
    if (!preset_n) begin
      apb_ready_q <= 1'b0;
      apb_error_q <= 1'b0;
      apb_rdata_q <= '0;
    end else if (apb_refuse || apb_abort) begin
      apb_ready_q <= 1'b1;
      apb_error_q <= 1'b1;
      apb_rdata_q <= '0;
    end else if (apb_finish) begin
      apb_ready_q <= 1'b1;
      apb_error_q <= regs_cdc_error;
      apb_rdata_q <= (apb_write_q || regs_cdc_error) ? '0 : regs_cdc_rdata;
    end else if (apb_state_q == APB_DONE && (apb_penable || !apb_psel)) begin
      apb_ready_q <= 1'b0;
      apb_error_q <= 1'b0;
      apb_rdata_q <= '0;
    end
  end

  assign apb_pready  = apb_ready_q;
  assign apb_pslverr = apb_error_q;
  assign apb_prdata  = apb_rdata_q;

  // Core side. The crossing is armed only once the request has been seen low
  // with no access in flight, so a request raised before a reset of either
  // side is never carried out after it.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      core_armed_q <= 1'b0;
    end else if (!apb_core_up) begin
      core_armed_q <= 1'b0;
    end else if (!apb_core_req && !core_req_q && !regs_cdc_ack) begin
      core_armed_q <= 1'b1;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      core_req_q <= 1'b0;
    end else if (!core_req_q && apb_core_req && core_armed_q && !regs_cdc_ack) begin
      core_req_q <= 1'b1;
    end else if (core_req_q && regs_cdc_ack && !apb_core_req) begin
      core_req_q <= 1'b0;
    end
  end

  assign cdc_regs_req   = core_req_q;
  assign cdc_regs_write = apb_write_q;
  assign cdc_regs_addr  = apb_addr_q;
  assign cdc_regs_wdata = apb_wdata_q;

endmodule
