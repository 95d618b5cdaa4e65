module akm_fabric
  import akm_pkg::*;
#(
    parameter int N = 8,
    parameter int M = 8,
    parameter int K = 8,
    parameter int Scheme = 0,
    parameter int ImCapacity = ImCellCapacity,
    localparam int P = N * K
) (
    input logic clk,
    input logic rst_n,

    input  logic [P-1:0]                s_axis_tvalid,
    output logic [P-1:0]                s_axis_tready,
    input  logic [P-1:0][BeatWidth-1:0] s_axis_tdata,
    input  logic [P-1:0]                s_axis_tlast,

    output logic [P-1:0]                m_axis_tvalid,
    input  logic [P-1:0]                m_axis_tready,
    output logic [P-1:0][BeatWidth-1:0] m_axis_tdata,
    output logic [P-1:0]                m_axis_tlast,
    output logic [P-1:0]                m_axis_tuser,

    input  logic        psel,
    input  logic        penable,
    input  logic        pwrite,
    input  logic [15:0] paddr,
    input  logic [31:0] pwdata,
    input  logic [ 3:0] pstrb,
    input  logic [ 2:0] pprot,
    output logic [31:0] prdata,
    output logic        pready,
    output logic        pslverr,

    output logic irq
);

  localparam int EventLanes = K + M + K;
  localparam int RegSlaves = K + M + K + 1;

  logic rst_sync;
  logic csr_rst;
  logic fault_rst;
  logic event_logged;

  // fault manager and register block
  logic [MaxModules-1:0] software_mask;
  logic [MaxModules-1:0] auto_mask_clear;
  logic [15:0] link_threshold;
  logic [3:0] auto_mask_limit;
  logic resync_request;
  resync_scope_e resync_request_scope;
  logic [FabricPortWidth-1:0] resync_request_index;
  logic [MaxModules-1:0] auto_mask;
  logic [MaxModules-1:0] effective_mask;
  logic mask_update;
  logic [MaxModules-1:0] mask_value;
  logic resync_update;
  resync_scope_e resync_scope;
  logic [FabricPortWidth-1:0] resync_index;
  logic cm_masked;
  logic threshold_crossed;
  logic log_overflowed;

  // links and messages, indexed from the driving side
  akm_link_if im_link[K*M] ();
  akm_link_if cm_in[M*K] ();
  akm_link_if cm_link[M*K] ();
  akm_link_if om_in[K*M] ();
  akm_sched_if sched_link[K*M] ();
  akm_sched_if cm_sched[M*K] ();
  akm_notice_if #(.Links(M)) notice[K*K] ();
  akm_notice_if #(.Links(M)) om_notice[K*K] ();
  akm_credit_if credit_bus[P] ();
  akm_ctrl_if control ();
  akm_event_if module_events[EventLanes] ();
  akm_reg_if indirect ();
  akm_reg_if unit_regs[RegSlaves] ();

  // Reset tree. Every module, and the register block and fault manager here,
  // takes the synchronized release through one register stage of its own, so
  // all slot timers leave reset in the same cycle.
  akm_reset_sync u_reset_sync (
      .clk  (clk),
      .rst_n(rst_n),
      .rst  (rst_sync)
  );

  akm_reset_stage u_csr_reset (
      .clk     (clk),
      .rst_n   (rst_n),
      .rst_sync(rst_sync),
      .rst     (csr_rst)
  );

  akm_reset_stage u_fault_reset (
      .clk     (clk),
      .rst_n   (rst_n),
      .rst_sync(rst_sync),
      .rst     (fault_rst)
  );

  // transpose IM-major wiring to CM-major and CM-major to OM-major
  for (genvar im = 0; im < K; im++) begin : g_im_cm
    for (genvar cm = 0; cm < M; cm++) begin : g_cm
      assign cm_in[cm*K+im].data = im_link[im*M+cm].data;
      assign cm_in[cm*K+im].side = im_link[im*M+cm].side;
      assign cm_sched[cm*K+im].request = sched_link[im*M+cm].request;
      assign cm_sched[cm*K+im].accept = sched_link[im*M+cm].accept;
      assign sched_link[im*M+cm].grant = cm_sched[cm*K+im].grant;
    end
  end

  for (genvar cm = 0; cm < M; cm++) begin : g_cm_om
    for (genvar om = 0; om < K; om++) begin : g_om
      assign om_in[om*M+cm].data = cm_link[cm*K+om].data;
      assign om_in[om*M+cm].side = cm_link[cm*K+om].side;
    end
  end

  for (genvar im = 0; im < K; im++) begin : g_notice
    for (genvar om = 0; om < K; om++) begin : g_om
      assign om_notice[om*K+im].valid  = notice[im*K+om].valid;
      assign om_notice[om*K+im].port   = notice[im*K+om].port;
      assign om_notice[om*K+im].parity = notice[im*K+om].parity;
    end
  end

  for (genvar im = 0; im < K; im++) begin : g_im
    akm_input_module #(
        .Modules       (K),
        .Ports         (N),
        .Links         (M),
        .Scheme        (Scheme),
        .BufferCapacity(ImCapacity)
    ) u_input_module (
        .clk          (clk),
        .rst_n        (rst_n),
        .rst_sync     (rst_sync),
        .module_index (ModuleWidth'(im)),
        .s_axis_tvalid(s_axis_tvalid[im*N+:N]),
        .s_axis_tready(s_axis_tready[im*N+:N]),
        .s_axis_tdata (s_axis_tdata[im*N+:N]),
        .s_axis_tlast (s_axis_tlast[im*N+:N]),
        .link         (im_link[im*M+:M]),
        .sched        (sched_link[im*M+:M]),
        .notices      (notice[im*K+:K]),
        .credits      (credit_bus),
        .control      (control),
        .events       (module_events[im]),
        .regs         (unit_regs[im])
    );
  end

  for (genvar cm = 0; cm < M; cm++) begin : g_cm
    akm_central_module #(
        .Modules(K),
        .Scheme (Scheme)
    ) u_central_module (
        .clk          (clk),
        .rst_n        (rst_n),
        .rst_sync     (rst_sync),
        .central_index(ModuleWidth'(cm)),
        .sched        (cm_sched[cm*K+:K]),
        .link_in      (cm_in[cm*K+:K]),
        .link_out     (cm_link[cm*K+:K]),
        .control      (control),
        .events       (module_events[K+cm]),
        .regs         (unit_regs[K+cm])
    );
  end

  for (genvar om = 0; om < K; om++) begin : g_om
    akm_output_module #(
        .Modules(K),
        .Ports  (N),
        .Links  (M)
    ) u_output_module (
        .clk          (clk),
        .rst_n        (rst_n),
        .rst_sync     (rst_sync),
        .module_index (ModuleWidth'(om)),
        .m_axis_tvalid(m_axis_tvalid[om*N+:N]),
        .m_axis_tready(m_axis_tready[om*N+:N]),
        .m_axis_tdata (m_axis_tdata[om*N+:N]),
        .m_axis_tlast (m_axis_tlast[om*N+:N]),
        .m_axis_tuser (m_axis_tuser[om*N+:N]),
        .link         (om_in[om*M+:M]),
        .notices      (om_notice[om*K+:K]),
        .credits      (credit_bus[om*N+:N]),
        .control      (control),
        .events       (module_events[K+M+om]),
        .regs         (unit_regs[K+M+om])
    );
  end

  akm_fault_manager #(
      .Modules(K),
      .Links  (M),
      .Ports  (N),
      .Sources(EventLanes)
  ) u_fault_manager (
      .clk                 (clk),
      .rst                 (fault_rst),
      .events              (module_events),
      .regs                (unit_regs[RegSlaves-1]),
      .event_logged        (event_logged),
      .software_mask       (software_mask),
      .auto_mask_clear     (auto_mask_clear),
      .link_threshold      (link_threshold),
      .auto_mask_limit     (auto_mask_limit),
      .resync_request      (resync_request),
      .resync_request_scope(resync_request_scope),
      .resync_request_index(resync_request_index),
      .auto_mask           (auto_mask),
      .effective_mask      (effective_mask),
      .mask_update         (mask_update),
      .mask_value          (mask_value),
      .resync_update       (resync_update),
      .resync_scope        (resync_scope),
      .resync_index        (resync_index),
      .cm_masked           (cm_masked),
      .threshold_crossed   (threshold_crossed),
      .log_overflowed      (log_overflowed)
  );

  akm_csr #(
      .N     (N),
      .M     (M),
      .K     (K),
      .Scheme(Scheme)
  ) u_csr (
      .clk                 (clk),
      .rst                 (csr_rst),
      .psel                (psel),
      .penable             (penable),
      .pwrite              (pwrite),
      .paddr               (paddr),
      .pwdata              (pwdata),
      .pstrb               (pstrb),
      .pprot               (pprot),
      .prdata              (prdata),
      .pready              (pready),
      .pslverr             (pslverr),
      .indirect            (indirect),
      .control             (control),
      .event_logged        (event_logged),
      .irq                 (irq),
      .software_mask       (software_mask),
      .auto_mask_clear     (auto_mask_clear),
      .link_threshold      (link_threshold),
      .auto_mask_limit     (auto_mask_limit),
      .resync_request      (resync_request),
      .resync_request_scope(resync_request_scope),
      .resync_request_index(resync_request_index),
      .auto_mask           (auto_mask),
      .effective_mask      (effective_mask),
      .mask_update         (mask_update),
      .mask_value          (mask_value),
      .resync_update       (resync_update),
      .resync_scope        (resync_scope),
      .resync_index        (resync_index),
      .cm_masked           (cm_masked),
      .threshold_crossed   (threshold_crossed),
      .log_overflowed      (log_overflowed)
  );

  akm_reg_fanout #(
      .Slaves(RegSlaves)
  ) u_reg_fanout (
      .upstream  (indirect),
      .downstream(unit_regs)
  );

endmodule
