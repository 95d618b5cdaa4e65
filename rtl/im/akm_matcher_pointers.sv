module akm_matcher_pointers
  import akm_pkg::*;
#(
    parameter int Modules = 8,
    parameter int Ports = 8,
    parameter int Links = 8,
    parameter int Scheme = 0,
    localparam int Queues = Modules * Ports,
    localparam int QueueIndexWidth = (Queues > 1) ? $clog2(Queues) : 1,
    localparam int LinkIndexWidth = (Links > 1) ? $clog2(Links) : 1,
    localparam int GroupIndexWidth = (Modules > 1) ? $clog2(Modules) : 1,
    localparam int MemberIndexWidth = (Ports > 1) ? $clog2(Ports) : 1,
    localparam bit MasterSlave = (Scheme == int'(SchemeCmsd)),
    localparam int LinkPointerWidth = MasterSlave ? GroupIndexWidth : QueueIndexWidth
) (
    input logic clk,
    input logic rst,

    input logic [ModuleWidth-1:0] module_index,

    input logic                           slot_last,
    input logic                           active_set,
    input logic                           sched_enable,
    input logic [Links-1:0]               grant_ok,
    input logic [Links-1:0][VoqWidth-1:0] grant_voq,

    output logic [Links-1:0][LinkPointerWidth-1:0] link_pointer,
    output logic [Queues-1:0][LinkIndexWidth-1:0] voq_pointer,
    output logic [Modules-1:0][Links-1:0][MemberIndexWidth-1:0] slave_pointer,

    akm_reg_if.slave regs
);

  // indirect address fields
  localparam int SpaceLsb = 12;
  localparam int SetBit = 11;
  localparam int InstanceLsb = 8;
  localparam int KindLsb = 6;
  localparam int KindWidth = 2;
  localparam int IndexWidth = 6;
  localparam int SlaveLinkWidth = 3;
  localparam int SlaveGroupWidth = IndexWidth - SlaveLinkWidth;

  // complete scheduler-off slots before pointer writes are taken
  localparam int DrainSlots = 2;
  localparam int DrainCountWidth = 2;

  typedef enum logic [KindWidth-1:0] {
    KindLink  = 2'd0,
    KindVoq   = 2'd1,
    KindSlave = 2'd2
  } pointer_kind_e;

  localparam int LinkPointerRange = MasterSlave ? Modules : Queues;

  // drain tracking
  logic [DrainCountWidth-1:0] drain_slots_q;
  logic                       slot_dirty_q;
  logic                       drained;

  always_ff @(posedge clk) begin
    if (rst) begin
      drain_slots_q <= '0;
      slot_dirty_q  <= 1'b1;
    end else if (slot_last) begin
      slot_dirty_q <= 1'b0;
      if (slot_dirty_q || sched_enable) drain_slots_q <= '0;
      else if (drain_slots_q != DrainCountWidth'(DrainSlots)) drain_slots_q <= drain_slots_q + 1'b1;
    end else if (sched_enable) begin
      slot_dirty_q  <= 1'b1;
      drain_slots_q <= '0;
    end
  end

  assign drained = (drain_slots_q == DrainCountWidth'(DrainSlots)) && !sched_enable;

  // request decode
  logic                    addressed;
  logic                    access_valid_q;
  logic                    access_write_q;
  logic                    access_set_q;
  logic [   KindWidth-1:0] access_kind_q;
  logic [  IndexWidth-1:0] access_index_q;
  logic [IndDataWidth-1:0] access_data_q;

  assign addressed = regs.req_valid
      && (regs.req_addr[SpaceLsb+:4] == IndMatcher)
      && (regs.req_addr[InstanceLsb+:ModuleWidth] == module_index);

  always_ff @(posedge clk) begin
    if (rst) begin
      access_valid_q <= 1'b0;
      access_write_q <= 1'b0;
      access_set_q   <= 1'b0;
      access_kind_q  <= '0;
      access_index_q <= '0;
      access_data_q  <= '0;
    end else begin
      access_valid_q <= addressed;
      access_write_q <= regs.req_write;
      access_set_q   <= regs.req_addr[SetBit];
      access_kind_q  <= regs.req_addr[KindLsb+:KindWidth];
      access_index_q <= regs.req_addr[IndexWidth-1:0];
      access_data_q  <= regs.req_wdata;
    end
  end

  logic [SlaveGroupWidth-1:0] slave_group;
  logic [ SlaveLinkWidth-1:0] slave_link;

  assign slave_group = access_index_q[SlaveLinkWidth+:SlaveGroupWidth];
  assign slave_link  = access_index_q[SlaveLinkWidth-1:0];

  // range checks
  logic index_ok;
  logic value_ok;
  logic access_refused;
  logic write_accept;

  always_comb begin
    index_ok = 1'b0;
    value_ok = 1'b0;
    case (access_kind_q)
      KindLink: begin
        index_ok = (int'(access_index_q) < Links);
        value_ok = (access_data_q < LinkPointerRange);
      end
      KindVoq: begin
        index_ok = (int'(access_index_q) < Queues);
        value_ok = (access_data_q < Links);
      end
      KindSlave: begin
        index_ok = MasterSlave && (int'(slave_group) < Modules) && (int'(slave_link) < Links);
        value_ok = (access_data_q < Ports);
      end
      default: ;
    endcase
  end

  assign access_refused = !index_ok || (access_write_q && (!value_ok || !drained));
  assign write_accept   = access_valid_q && access_write_q && !access_refused;

  // Set 0 and set 1 are held as the active set, which this slot's phase 1 reads, and the
  // standby set, which belongs to the matching in phase 2. The two swap at every slot boundary,
  // so the grant step always starts from flops without a set select in front of it.
  logic [Links-1:0][LinkPointerWidth-1:0] link_standby;
  logic [Queues-1:0][LinkIndexWidth-1:0] voq_standby;
  logic [Modules-1:0][Links-1:0][MemberIndexWidth-1:0] slave_standby;

  // set of the access before and after this edge
  logic read_active;
  logic write_active;

  assign read_active  = (access_set_q == active_set);
  assign write_active = (access_set_q == (active_set ^ slot_last));

  // read mux
  logic [Links-1:0][LinkPointerWidth-1:0] link_read_set;
  logic [Queues-1:0][LinkIndexWidth-1:0] voq_read_set;
  logic [Modules-1:0][Links-1:0][MemberIndexWidth-1:0] slave_read_set;
  logic [IndDataWidth-1:0] read_value;

  assign link_read_set  = read_active ? link_pointer : link_standby;
  assign voq_read_set   = read_active ? voq_pointer : voq_standby;
  assign slave_read_set = read_active ? slave_pointer : slave_standby;

  always_comb begin
    read_value = '0;
    case (access_kind_q)
      KindLink: begin
        for (int link = 0; link < Links; link++) begin
          if (int'(access_index_q) == link) read_value = IndDataWidth'(link_read_set[link]);
        end
      end
      KindVoq: begin
        for (int voq = 0; voq < Queues; voq++) begin
          if (int'(access_index_q) == voq) read_value = IndDataWidth'(voq_read_set[voq]);
        end
      end
      KindSlave: begin
        for (int group = 0; group < Modules; group++) begin
          for (int link = 0; link < Links; link++) begin
            if ((int'(slave_group) == group) && (int'(slave_link) == link)) begin
              read_value = IndDataWidth'(slave_read_set[group][link]);
            end
          end
        end
      end
      default: read_value = '0;
    endcase
  end

  always_ff @(posedge clk) begin
    if (rst) begin
      regs.rsp_valid <= 1'b0;
      regs.rsp_error <= 1'b0;
      regs.rsp_rdata <= '0;
    end else begin
      regs.rsp_valid <= access_valid_q;
      regs.rsp_error <= access_valid_q && access_refused;
      regs.rsp_rdata <= (access_valid_q && !access_write_q && index_ok) ? read_value : '0;
    end
  end

  // grants of the matching in phase 2 move the standby set
  logic [ Links-1:0][LinkPointerWidth-1:0] link_moved;
  logic [Queues-1:0][  LinkIndexWidth-1:0] voq_moved;

  always_comb begin
    link_moved = link_standby;
    voq_moved  = voq_standby;
    for (int link = 0; link < Links; link++) begin
      for (int voq = 0; voq < Queues; voq++) begin
        if (grant_ok[link] && (grant_voq[link] == VoqWidth'(voq))) begin
          if (MasterSlave) begin
            link_moved[link] = LinkPointerWidth'((voq % Modules + 1) % Modules);
          end else begin
            link_moved[link] = LinkPointerWidth'((voq + 1) % Queues);
          end
          voq_moved[voq] = LinkIndexWidth'((link + 1) % Links);
        end
      end
    end
  end

  // swap at the boundary, then register write
  logic [ Links-1:0][LinkPointerWidth-1:0] link_active_next;
  logic [ Links-1:0][LinkPointerWidth-1:0] link_standby_next;
  logic [Queues-1:0][  LinkIndexWidth-1:0] voq_active_next;
  logic [Queues-1:0][  LinkIndexWidth-1:0] voq_standby_next;

  // A write is taken only when drained, so no grant_ok is expected in the same cycle. If one
  // comes anyway the write wins for the pointer it names.
  always_comb begin
    link_active_next  = link_pointer;
    link_standby_next = link_standby;
    voq_active_next   = voq_pointer;
    voq_standby_next  = voq_standby;

    if (slot_last) begin
      link_active_next  = link_moved;
      link_standby_next = link_pointer;
      voq_active_next   = voq_moved;
      voq_standby_next  = voq_pointer;
    end

    if (write_accept && (access_kind_q == KindLink)) begin
      for (int link = 0; link < Links; link++) begin
        if (int'(access_index_q) == link) begin
          if (write_active) link_active_next[link] = LinkPointerWidth'(access_data_q);
          else link_standby_next[link] = LinkPointerWidth'(access_data_q);
        end
      end
    end

    if (write_accept && (access_kind_q == KindVoq)) begin
      for (int voq = 0; voq < Queues; voq++) begin
        if (int'(access_index_q) == voq) begin
          if (write_active) voq_active_next[voq] = LinkIndexWidth'(access_data_q);
          else voq_standby_next[voq] = LinkIndexWidth'(access_data_q);
        end
      end
    end
  end

  always_ff @(posedge clk) begin
    if (rst) begin
      link_pointer <= '0;
      link_standby <= '0;
      voq_pointer  <= '0;
      voq_standby  <= '0;
    end else begin
      link_pointer <= link_active_next;
      link_standby <= link_standby_next;
      voq_pointer  <= voq_active_next;
      voq_standby  <= voq_standby_next;
    end
  end

  // slave pointers, cmsd build only
  if (MasterSlave) begin : g_slave
    logic [Modules-1:0][Links-1:0][MemberIndexWidth-1:0] slave_moved;
    logic [Modules-1:0][Links-1:0][MemberIndexWidth-1:0] slave_active_next;
    logic [Modules-1:0][Links-1:0][MemberIndexWidth-1:0] slave_standby_next;

    always_comb begin
      slave_moved = slave_standby;
      for (int link = 0; link < Links; link++) begin
        for (int group = 0; group < Modules; group++) begin
          for (int member = 0; member < Ports; member++) begin
            if (grant_ok[link] && (grant_voq[link] == VoqWidth'(member * Modules + group))) begin
              slave_moved[group][link] = MemberIndexWidth'((member + 1) % Ports);
            end
          end
        end
      end
    end

    always_comb begin
      slave_active_next  = slave_pointer;
      slave_standby_next = slave_standby;

      if (slot_last) begin
        slave_active_next  = slave_moved;
        slave_standby_next = slave_pointer;
      end

      if (write_accept && (access_kind_q == KindSlave)) begin
        for (int group = 0; group < Modules; group++) begin
          for (int link = 0; link < Links; link++) begin
            if ((int'(slave_group) == group) && (int'(slave_link) == link)) begin
              if (write_active) slave_active_next[group][link] = MemberIndexWidth'(access_data_q);
              else slave_standby_next[group][link] = MemberIndexWidth'(access_data_q);
            end
          end
        end
      end
    end

    always_ff @(posedge clk) begin
      if (rst) begin
        slave_pointer <= '0;
        slave_standby <= '0;
      end else begin
        slave_pointer <= slave_active_next;
        slave_standby <= slave_standby_next;
      end
    end
  end else begin : g_no_slave
    assign slave_pointer = '0;
    assign slave_standby = '0;
  end

endmodule
