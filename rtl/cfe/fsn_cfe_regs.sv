module fsn_cfe_regs
  import fsn_pkg::*;
#(
    parameter fsn_cfg_t CFG = FSN_CFG_LARGE,
    parameter type apb_req_t = fsn_apb_req_t,
    parameter type apb_rsp_t = fsn_apb_rsp_t,
    localparam int unsigned Slots = STATE_SETS,
    localparam int unsigned Events = 17,
    localparam int unsigned WideWidth = 48,
    localparam int unsigned LogCountWidth = 5
) (
    input logic clk_i,
    input logic rst_ni,
    input logic active_i,
    // the protection bits are not checked
    // verilator lint_off UNUSEDSIGNAL
    input apb_req_t apb_req_i,
    // verilator lint_on UNUSEDSIGNAL
    output apb_rsp_t apb_rsp_o,
    output logic irq_o,

    // control
    output logic enable_o,
    output logic soft_abort_o,
    output logic counter_clear_o,
    output logic epoch_restart_o,
    output addr_t pool_base_o,
    output logic [CHUNK_W-1:0] pool_chunks_o,
    output logic [15:0] age_limit_o,
    output logic [15:0] vertex_limit_o,
    output logic [15:0] t_rp_o,
    output logic [15:0] t_rcd_o,
    output logic [15:0] t_ac_o,
    output logic [15:0] t_ck_o,
    output logic [1:0] width_log2_o,

    // status
    input logic idle_i,
    input fsn_phase_e phase_i,
    input logic busy_i,
    input logic abort_i,
    input logic in_pass_i,
    input logic discard_i,
    input logic [Slots-1:0] slots_used_i,
    input logic [EPOCH_W-1:0] last_epoch_i,

    // error log
    input logic log_empty_i,
    input logic log_overflow_i,
    input logic [LogCountWidth-1:0] log_count_i,
    input fsn_err_code_e log_code_i,
    input logic [3:0] log_source_i,
    input logic log_abort_i,
    input logic [ADDR_W-1:0] log_info_i,
    output logic log_pop_o,
    output logic log_overflow_clear_o,

    // interrupt events
    input logic error_event_i,
    input logic overflow_event_i,
    input logic pass_done_i,
    input logic abort_done_i,

    // counters
    input logic [Events-1:0][31:0] event_count_i,
    input logic [WideWidth-1:0] read_bytes_i,
    input logic [WideWidth-1:0] write_bytes_i,
    input logic [WideWidth-1:0] access_time_i,
    input logic [31:0] read_bursts_i,
    input logic [31:0] write_bursts_i
);

  // register offsets
  localparam logic [11:0] RegId = 12'h000;
  localparam logic [11:0] RegBuild = 12'h004;
  localparam logic [11:0] RegControl = 12'h010;
  localparam logic [11:0] RegStatus = 12'h014;
  localparam logic [11:0] RegIrqStatus = 12'h018;
  localparam logic [11:0] RegIrqEnable = 12'h01C;
  localparam logic [11:0] RegPoolBaseLo = 12'h020;
  localparam logic [11:0] RegPoolBaseHi = 12'h024;
  localparam logic [11:0] RegPoolChunks = 12'h028;
  localparam logic [11:0] RegAgeLimit = 12'h02C;
  localparam logic [11:0] RegLastEpoch = 12'h030;
  localparam logic [11:0] RegVertexLimit = 12'h034;
  localparam logic [11:0] RegLogHead = 12'h040;
  localparam logic [11:0] RegLogInfoLo = 12'h044;
  localparam logic [11:0] RegLogInfoHi = 12'h048;
  localparam logic [11:0] RegEventBase = 12'h100;
  localparam logic [11:0] RegReadBytesLo = 12'h200;
  localparam logic [11:0] RegReadBytesHi = 12'h204;
  localparam logic [11:0] RegWriteBytesLo = 12'h208;
  localparam logic [11:0] RegWriteBytesHi = 12'h20C;
  localparam logic [11:0] RegTimeLo = 12'h210;
  localparam logic [11:0] RegTimeHi = 12'h214;
  localparam logic [11:0] RegReadBursts = 12'h218;
  localparam logic [11:0] RegWriteBursts = 12'h21C;
  localparam logic [11:0] RegTrp = 12'h240;
  localparam logic [11:0] RegTrcd = 12'h244;
  localparam logic [11:0] RegTac = 12'h248;
  localparam logic [11:0] RegTck = 12'h24C;
  localparam logic [11:0] RegDramWidth = 12'h250;

  localparam logic [31:0] IdValue = 32'h4653_4E01;
  localparam logic [31:0] BuildValue = {
    16'(CFG.tags), 8'(CFG.tile_size), 4'(CFG.render_targets), 4'(CFG.lanes)
  };

  localparam int unsigned IrqBits = 4;

  logic setup;
  logic access;
  logic write;
  logic read;
  logic [11:0] address;
  logic [31:0] strobe_mask;
  logic [31:0] write_data;

  logic [31:0] read_data;
  logic read_error;
  logic write_error;
  logic [31:0] rdata_q;
  logic slverr_q;
  logic pready_q;
  logic capture;
  logic pop_armed_q;

  logic enable_q;
  logic [IrqBits-1:0] irq_status_q;
  logic [IrqBits-1:0] irq_enable_q;
  logic [ADDR_W-1:12] pool_base_q;
  logic [CHUNK_W-1:0] pool_chunks_q;
  logic [15:0] age_limit_q;
  logic [15:0] vertex_limit_q;
  logic [15:0] t_rp_q;
  logic [15:0] t_rcd_q;
  logic [15:0] t_ac_q;
  logic [15:0] t_ck_q;
  logic [1:0] width_log2_q;
  logic [2:0][15:0] high_q;
  logic [IrqBits-1:0] irq_set;

  assign setup = apb_req_i.psel && !apb_req_i.penable;
  assign access = apb_req_i.psel && apb_req_i.penable && pready_q;
  assign capture = apb_req_i.psel && !(apb_req_i.penable && pready_q);
  assign write = access && apb_req_i.pwrite && !slverr_q;
  assign read = access && !apb_req_i.pwrite;
  assign address = {apb_req_i.paddr[11:2], 2'b00};

  always_comb begin
    for (int b = 0; b < 4; b++) begin
      strobe_mask[8*b+:8] = {8{apb_req_i.pstrb[b]}};
    end
  end

  assign write_data = apb_req_i.pwdata & strobe_mask;

  function automatic logic [31:0] merge(logic [31:0] old_value, logic [31:0] mask,
                                        logic [31:0] value);
    return (old_value & ~mask) | (value & mask);
  endfunction

  // read mux and access rules
  always_comb begin
    read_data   = '0;
    read_error  = 1'b0;
    write_error = 1'b0;
    case (address)
      RegId: begin
        read_data   = IdValue;
        write_error = 1'b1;
      end
      RegBuild: begin
        read_data   = BuildValue;
        write_error = 1'b1;
      end
      RegControl: read_data = {31'd0, enable_q};
      RegStatus: begin
        read_data = {
          8'd0,
          slots_used_i,
          6'd0,
          discard_i,
          in_pass_i,
          log_overflow_i,
          abort_i,
          !log_empty_i,
          busy_i,
          phase_i,
          idle_i
        };
        write_error = 1'b1;
      end
      RegIrqStatus: read_data = 32'(irq_status_q);
      RegIrqEnable: read_data = 32'(irq_enable_q);
      RegPoolBaseLo: read_data = {pool_base_q[31:12], 12'd0};
      RegPoolBaseHi: read_data = 32'(pool_base_q[ADDR_W-1:32]);
      RegPoolChunks: read_data = 32'(pool_chunks_q);
      RegAgeLimit: read_data = 32'(age_limit_q);
      RegVertexLimit: read_data = 32'(vertex_limit_q);
      RegLastEpoch: begin
        read_data   = 32'(last_epoch_i);
        write_error = 1'b1;
      end
      RegLogHead: begin
        read_data = {
          3'd0,
          log_count_i,
          6'd0,
          log_overflow_i,
          log_empty_i,
          3'd0,
          log_abort_i,
          log_source_i,
          log_code_i
        };
      end
      RegLogInfoLo: begin
        read_data   = log_info_i[31:0];
        write_error = 1'b1;
      end
      RegLogInfoHi: begin
        read_data   = 32'(log_info_i[ADDR_W-1:32]);
        write_error = 1'b1;
      end
      RegReadBytesLo: begin
        read_data   = read_bytes_i[31:0];
        write_error = 1'b1;
      end
      RegReadBytesHi: begin
        read_data   = 32'(high_q[0]);
        write_error = 1'b1;
      end
      RegWriteBytesLo: begin
        read_data   = write_bytes_i[31:0];
        write_error = 1'b1;
      end
      RegWriteBytesHi: begin
        read_data   = 32'(high_q[1]);
        write_error = 1'b1;
      end
      RegTimeLo: begin
        read_data   = access_time_i[31:0];
        write_error = 1'b1;
      end
      RegTimeHi: begin
        read_data   = 32'(high_q[2]);
        write_error = 1'b1;
      end
      RegReadBursts: begin
        read_data   = read_bursts_i;
        write_error = 1'b1;
      end
      RegWriteBursts: begin
        read_data   = write_bursts_i;
        write_error = 1'b1;
      end
      RegTrp: read_data = 32'(t_rp_q);
      RegTrcd: read_data = 32'(t_rcd_q);
      RegTac: read_data = 32'(t_ac_q);
      RegTck: read_data = 32'(t_ck_q);
      RegDramWidth: read_data = 32'(width_log2_q);
      default: begin
        if (address >= RegEventBase && address < RegEventBase + 12'(4 * Events)) begin
          for (int e = 0; e < Events; e++) begin
            if (address[6:2] == 5'(e)) read_data = event_count_i[e];
          end
          write_error = 1'b1;
        end else begin
          read_error = 1'b1;
        end
      end
    endcase
  end

  // response registered at the setup phase, or in a wait state after reset
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      pready_q <= 1'b0;
    end else begin
      pready_q <= capture && active_i;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      rdata_q <= '0;
      slverr_q <= 1'b0;
      pop_armed_q <= 1'b0;
      high_q <= '0;
    end else if (capture) begin
      rdata_q <= apb_req_i.pwrite ? '0 : read_data;
      slverr_q <= read_error || (apb_req_i.pwrite && write_error);
      pop_armed_q <= !apb_req_i.pwrite && (address == RegLogInfoHi) && !log_empty_i;
      if (!apb_req_i.pwrite) begin
        case (address)
          RegReadBytesLo: high_q[0] <= read_bytes_i[WideWidth-1:32];
          RegWriteBytesLo: high_q[1] <= write_bytes_i[WideWidth-1:32];
          RegTimeLo: high_q[2] <= access_time_i[WideWidth-1:32];
          default: ;
        endcase
      end
    end
  end

  always_comb begin
    apb_rsp_o = '0;
    apb_rsp_o.pready = pready_q;
    apb_rsp_o.prdata = pready_q ? rdata_q : '0;
    apb_rsp_o.pslverr = pready_q && slverr_q;
  end

  assign log_pop_o = read && pop_armed_q;
  assign log_overflow_clear_o = write && (address == RegLogHead) && write_data[17];
  assign soft_abort_o = write && (address == RegControl) && write_data[1];
  assign counter_clear_o = write && (address == RegControl) && write_data[2];
  assign epoch_restart_o = write && (address == RegControl) && write_data[3];

  // writable registers
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      enable_q <= 1'b1;
      irq_enable_q <= '0;
      pool_base_q <= '0;
      pool_chunks_q <= '0;
      age_limit_q <= 16'd1024;
      vertex_limit_q <= 16'd4096;
      t_rp_q <= 16'd15000;
      t_rcd_q <= 16'd15000;
      t_ac_q <= 16'd5000;
      t_ck_q <= 16'd5000;
      width_log2_q <= 2'd2;
    end else if (write) begin
      case (address)
        RegControl: enable_q <= merge({31'd0, enable_q}, strobe_mask, apb_req_i.pwdata) != '0;
        RegIrqEnable:
        irq_enable_q <= IrqBits'(merge(32'(irq_enable_q), strobe_mask, apb_req_i.pwdata));
        RegPoolBaseLo: begin
          pool_base_q[31:12] <=
              20'(merge({pool_base_q[31:12], 12'd0}, strobe_mask, apb_req_i.pwdata) >> 12);
        end
        RegPoolBaseHi: begin
          pool_base_q[ADDR_W-1:32] <=
              8'(merge(32'(pool_base_q[ADDR_W-1:32]), strobe_mask, apb_req_i.pwdata));
        end
        RegPoolChunks: begin
          pool_chunks_q <= CHUNK_W'(merge(32'(pool_chunks_q), strobe_mask, apb_req_i.pwdata));
        end
        RegAgeLimit: age_limit_q <= 16'(merge(32'(age_limit_q), strobe_mask, apb_req_i.pwdata));
        RegVertexLimit: begin
          vertex_limit_q <= 16'(merge(32'(vertex_limit_q), strobe_mask, apb_req_i.pwdata));
        end
        RegTrp: t_rp_q <= 16'(merge(32'(t_rp_q), strobe_mask, apb_req_i.pwdata));
        RegTrcd: t_rcd_q <= 16'(merge(32'(t_rcd_q), strobe_mask, apb_req_i.pwdata));
        RegTac: t_ac_q <= 16'(merge(32'(t_ac_q), strobe_mask, apb_req_i.pwdata));
        RegTck: t_ck_q <= 16'(merge(32'(t_ck_q), strobe_mask, apb_req_i.pwdata));
        RegDramWidth: width_log2_q <= 2'(merge(32'(width_log2_q), strobe_mask, apb_req_i.pwdata));
        default: ;
      endcase
    end
  end

  // interrupt, set wins over clear
  assign irq_set = {overflow_event_i, abort_done_i, pass_done_i, error_event_i};

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      irq_status_q <= '0;
    end else begin
      for (int b = 0; b < IrqBits; b++) begin
        if (irq_set[b]) begin
          irq_status_q[b] <= 1'b1;
        end else if (write && address == RegIrqStatus && write_data[b]) begin
          irq_status_q[b] <= 1'b0;
        end
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      irq_o <= 1'b0;
    end else begin
      irq_o <= |(irq_status_q & irq_enable_q);
    end
  end

  assign enable_o = enable_q;
  assign pool_base_o = {pool_base_q, 12'd0};
  assign pool_chunks_o = pool_chunks_q;
  assign age_limit_o = age_limit_q;
  assign vertex_limit_o = vertex_limit_q;
  assign t_rp_o = t_rp_q;
  assign t_rcd_o = t_rcd_q;
  assign t_ac_o = t_ac_q;
  assign t_ck_o = t_ck_q;
  assign width_log2_o = width_log2_q;

  // assertions
  assert property (@(posedge clk_i) disable iff (!rst_ni) apb_req_i.penable |-> apb_req_i.psel);
  assert property (@(posedge clk_i) disable iff (!rst_ni) setup && active_i |=> access);
  assert property (@(posedge clk_i) disable iff (!rst_ni) !active_i |-> !apb_rsp_o.pready);
  assert property (@(posedge clk_i) disable iff (!rst_ni) apb_rsp_o.pready |-> access);
  assert property (@(posedge clk_i) disable iff (!rst_ni) log_pop_o |-> !log_empty_i);

endmodule
