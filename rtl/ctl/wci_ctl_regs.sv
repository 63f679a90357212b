`include "wci_assert.svh"

module wci_ctl_regs
  import wci_cfg_pkg::*;
  import wci_pkg::*;
#(
    parameter int unsigned BLOCK_SIZES[BLOCK_COUNT] = '{default: 1},
    parameter int unsigned WORD_COUNT = BLOCK_COUNT,
    parameter int unsigned WORD_INDEX_W = (WORD_COUNT > 1) ? $clog2(WORD_COUNT) : 1
) (
    input logic clk_i,
    input logic rst_ni,

    // host
    input  logic [APB_ADDR_W-1:0] paddr_i,
    input  logic                  psel_i,
    input  logic                  penable_i,
    input  logic                  pwrite_i,
    input  logic [APB_DATA_W-1:0] pwdata_i,
    input  logic [           3:0] pstrb_i,
    output logic [APB_DATA_W-1:0] prdata_o,
    output logic                  pready_o,
    output logic                  pslverr_o,

    // register blocks
    input  logic [  WORD_COUNT-1:0][APB_DATA_W-1:0] shadow_i,
    output logic                                    shadow_write_o,
    output logic [WORD_INDEX_W-1:0]                 shadow_word_o,
    output logic [  APB_DATA_W-1:0]                 shadow_wdata_o,
    output logic [             3:0]                 shadow_wstrb_o,
    input  logic                                    copy_i,
    output logic                                    commit_pending_o,

    // tables
    output wci_cfg_req_t [UNIT_COUNT-1:0] cfg_req_o,
    input  wci_cfg_rsp_t [UNIT_COUNT-1:0] cfg_rsp_i,

    // unit status
    input logic             asleep_i,
    input logic             frame_start_i,
    input wci_fft_status_t  fft_status_i,
    input wci_tree_status_t tree_status_i,
    input wci_strategy_t    strategy_i,
    input wci_stim_status_t stim_status_i,
    input wci_link_status_t link_status_i,
    input wci_bil_status_t  bil_status_i,
    input wci_aco_status_t  aco_status_i,

    output wci_command_t command_o,
    output logic         irq_o
);

  localparam int unsigned LiveIndexW = 6;
  localparam int unsigned IndexW = (WORD_INDEX_W > LiveIndexW) ? WORD_INDEX_W : LiveIndexW;
  localparam int unsigned BlockIndexW = 7;
  localparam int unsigned CountW = 16;

  // ctrl and clear fields
  localparam int unsigned CtrlCommit = 0;
  localparam int unsigned CtrlSwap = 1;
  localparam int unsigned CtrlTelemetry = 2;
  localparam int unsigned CtrlElectrode = 8;

  // peer record fields
  localparam int unsigned PeerSlot = 0;
  localparam int unsigned PeerHop = 8;
  localparam int unsigned PeerRole = 16;
  localparam int unsigned PeerStatus = 24;
  localparam int unsigned PeerValid = 31;

  // acoustic status fields
  localparam int unsigned AcoClipCount = 0;
  localparam int unsigned AcoOverflow = 16;
  localparam int unsigned AcoOverload = 17;
  localparam int unsigned AcoOutputOn = 18;
  localparam int unsigned AcoSettled = 19;
  localparam int unsigned ClearAcoustic = 6;

  function automatic int unsigned block_offset(int unsigned block);
    int unsigned sum = 0;
    for (int unsigned b = 0; b < block; b++) begin
      sum += BLOCK_SIZES[b];
    end
    return sum;
  endfunction

  wci_apb_state_e state_q, state_d;
  wci_apb_target_e target_q, target_d;
  logic [IndexW-1:0] index_q, index_d;
  wci_unit_e unit_q, unit_d;
  logic write_q, write_d;
  wci_cfg_req_t request_q, request_d;
  logic [APB_DATA_W-1:0] prdata_q, prdata_d;
  logic pready_q, pready_d;
  logic pslverr_q, pslverr_d;

  logic commit_pending_q, commit_pending_d;
  logic [ELECTRODE_W-1:0] electrode_q, electrode_d;
  logic [IRQ_COUNT-1:0] irq_status_q, irq_status_d;
  logic [IRQ_COUNT-1:0] irq_enable_q, irq_enable_d;
  logic irq_q;
  logic [CountW-1:0] drop_count_q, drop_count_d;
  logic [APB_DATA_W-1:0] frame_count_q, frame_count_d;
  logic [CountW-1:0] telemetry_count_q, telemetry_count_d;
  logic [CountW-1:0] discard_count_q, discard_count_d;
  logic [CountW-1:0] clip_count_q, clip_count_d;
  logic aco_overflow_q, aco_overflow_d;
  logic aco_overload_q, aco_overload_d;
  logic clear_acoustic;
  wci_command_t command_q, command_d;

  // decode results
  wci_apb_target_e decode_target;
  logic decode_error;
  logic [IndexW-1:0] decode_index;
  wci_unit_e decode_unit;
  logic [BlockIndexW-1:0] block;
  logic [3:0] region;
  logic [CFG_ADDR_W-1:0] table_addr;

  // live register read
  logic [APB_ADDR_W-1:0] word_addr;
  logic live_hit;
  logic live_read_only;
  logic [APB_DATA_W-1:0] live_rdata;
  logic [APB_DATA_W-1:0] build_word;
  logic [APB_DATA_W-1:0] status_word;
  logic [APB_DATA_W-1:0] ctrl_word;
  logic [APB_DATA_W-1:0] peer_word;
  logic [APB_DATA_W-1:0] aco_word;

  // host write
  logic complete;
  logic live_write;
  logic [7:0] write_byte0;
  logic [IRQ_COUNT-1:0] write_mask;
  logic [IRQ_COUNT-1:0] irq_events;
  logic [IRQ_COUNT-1:0] irq_clear;
  logic commit_request;

  wci_cfg_rsp_t response;

  // live register contents
  assign build_word = {
    4'(STRATEGY_COUNT),
    4'(TREE_COUNT),
    8'(ELECTRODE_COUNT),
    8'(CHANNEL_COUNT),
    4'(MIC_COUNT),
    TREE_IN_SRAM,
    HAS_ACCESSORY,
    HAS_BEAMFORMER,
    BUILD_SMALL
  };

  always_comb begin
    status_word = '0;
    status_word[0] = asleep_i;
    status_word[1] = stim_status_i.stimulating;
    status_word[2] = stim_status_i.lockout;
    status_word[3] = strategy_i.fading;
    status_word[4+:STRATEGY_W] = strategy_i.active;
    status_word[8] = commit_pending_q;
    status_word[9] = tree_status_i.swap_pending;
    status_word[10] = tree_status_i.active_image;
    status_word[11] = tree_status_i.image_error;
    status_word[12] = fft_status_i.overflow;
    status_word[13] = link_status_i.telemetry_failure;
    status_word[14] = bil_status_i.locked;

    ctrl_word = '0;
    ctrl_word[CtrlCommit] = commit_pending_q;
    ctrl_word[CtrlSwap] = tree_status_i.swap_pending;
    ctrl_word[CtrlElectrode+:ELECTRODE_W] = electrode_q;

    peer_word = '0;
    peer_word[PeerSlot+:8] = bil_status_i.peer.slot;
    peer_word[PeerHop+:HOP_W] = bil_status_i.peer.hop;
    peer_word[PeerRole] = bil_status_i.peer.role;
    peer_word[PeerStatus+:4] = bil_status_i.peer.status;
    peer_word[PeerValid] = bil_status_i.peer.valid;

    aco_word = '0;
    aco_word[AcoClipCount+:CountW] = clip_count_q;
    aco_word[AcoOverflow] = aco_overflow_q;
    aco_word[AcoOverload] = aco_overload_q;
    aco_word[AcoOutputOn] = aco_status_i.output_on;
    aco_word[AcoSettled] = aco_status_i.settled;
  end

  assign word_addr = {paddr_i[APB_ADDR_W-1:2], 2'b00};

  always_comb begin
    live_hit = 1'b1;
    live_read_only = 1'b1;
    live_rdata = '0;
    case (word_addr)
      ADDR_ID: live_rdata = BLOCK_ID;
      ADDR_BUILD: live_rdata = build_word;
      ADDR_CTRL: begin
        live_read_only = 1'b0;
        live_rdata = ctrl_word;
      end
      ADDR_STATUS: live_rdata = status_word;
      ADDR_IRQ_STATUS: begin
        live_read_only = 1'b0;
        live_rdata = APB_DATA_W'(irq_status_q);
      end
      ADDR_IRQ_ENABLE: begin
        live_read_only = 1'b0;
        live_rdata = APB_DATA_W'(irq_enable_q);
      end
      ADDR_CLEAR: live_read_only = 1'b0;
      ADDR_DROP_COUNT: live_rdata = APB_DATA_W'(drop_count_q);
      ADDR_FRAME_COUNT: live_rdata = frame_count_q;
      ADDR_SEQUENCE: live_rdata = APB_DATA_W'(link_status_i.seq);
      ADDR_FAULT: live_rdata = APB_DATA_W'(link_status_i.fault);
      ADDR_COMPLIANCE: live_rdata = APB_DATA_W'(link_status_i.compliance);
      ADDR_TELEMETRY: begin
        live_rdata = APB_DATA_W'(telemetry_count_q);
        live_rdata[CountW] = link_status_i.telemetry_failure;
      end
      ADDR_BIL_PHASE: live_rdata = APB_DATA_W'($signed(bil_status_i.phase_error));
      ADDR_BIL_FREQ: live_rdata = APB_DATA_W'($signed(bil_status_i.freq));
      ADDR_BIL_DISCARD: live_rdata = APB_DATA_W'(discard_count_q);
      ADDR_BIL_PEER: live_rdata = peer_word;
      ADDR_ACO_STATUS: live_rdata = aco_word;
      default: live_hit = 1'b0;
    endcase
  end

  // address decode
  assign region = paddr_i[APB_ADDR_W-1:APB_ADDR_W-4];
  assign table_addr = (region[3:2] == REGION_TREE) ? paddr_i[CFG_ADDR_W+1:2] :
      CFG_ADDR_W'(paddr_i[11:2]);
  assign block = paddr_i[11:5] - BlockIndexW'(REG_BLOCK_BASE >> 5);

  always_comb begin
    decode_target = TARGET_NONE;
    decode_error  = 1'b1;
    decode_index  = '0;
    decode_unit   = UNIT_PDM;

    if (region == 4'h0) begin
      if (paddr_i[11:8] == 4'h0) begin
        if (live_hit) begin
          decode_target = TARGET_LIVE;
          decode_error  = pwrite_i && live_read_only;
          decode_index  = IndexW'(paddr_i[LiveIndexW+1:2]);
        end
      end else begin
        for (int unsigned b = 0; b < BLOCK_COUNT; b++) begin
          if (32'(block) == b && 32'(paddr_i[4:2]) < BLOCK_SIZES[b]) begin
            decode_target = TARGET_SHADOW;
            decode_error  = 1'b0;
            decode_index  = IndexW'(block_offset(b) + 32'(paddr_i[4:2]));
          end
        end
      end
    end else begin
      decode_target = TARGET_TABLE;
      case (region)
        REGION_ENV:  decode_unit = UNIT_ENV;
        REGION_SEL:  decode_unit = UNIT_SEL;
        REGION_MAP:  decode_unit = UNIT_MAP;
        REGION_STIM: decode_unit = UNIT_STIM;
        REGION_LINK: decode_unit = UNIT_LINK;
        REGION_ACO:  decode_unit = UNIT_ACO;
        default: begin
          if (region[3:2] == REGION_TREE) begin
            decode_unit = UNIT_TREE;
          end else begin
            decode_target = TARGET_NONE;
          end
        end
      endcase
      if (decode_target == TARGET_TABLE) begin
        decode_error = pwrite_i && pstrb_i != 4'hF;
      end
    end
  end

  // transfer sequence
  assign response = cfg_rsp_i[unit_q];

  always_comb begin
    state_d   = state_q;
    target_d  = target_q;
    index_d   = index_q;
    unit_d    = unit_q;
    write_d   = write_q;
    request_d = request_q;
    prdata_d  = '0;
    pready_d  = 1'b0;
    pslverr_d = 1'b0;

    unique case (state_q)
      APB_IDLE: begin
        if (psel_i) begin
          target_d = decode_target;
          index_d  = decode_index;
          unit_d   = decode_unit;
          write_d  = pwrite_i;
          if (decode_target == TARGET_TABLE && !decode_error) begin
            request_d.valid = 1'b1;
            request_d.write = pwrite_i;
            request_d.addr  = table_addr;
            request_d.wdata = pwdata_i;
            state_d         = APB_TABLE;
          end else begin
            pready_d  = 1'b1;
            pslverr_d = decode_error;
            if (!decode_error && !pwrite_i) begin
              prdata_d = (decode_target == TARGET_LIVE) ? live_rdata :
                  shadow_i[decode_index[WORD_INDEX_W-1:0]];
            end
            state_d = APB_RESPOND;
          end
        end
      end
      APB_TABLE: begin
        if (response.ack) begin
          request_d.valid = 1'b0;
          pready_d        = 1'b1;
          pslverr_d       = response.error;
          if (!response.error && !write_q) begin
            prdata_d = response.rdata;
          end
          state_d = APB_RESPOND;
        end
      end
      APB_RESPOND: begin
        state_d = APB_IDLE;
      end
      default: state_d = APB_IDLE;
    endcase
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      state_q   <= APB_IDLE;
      target_q  <= TARGET_NONE;
      index_q   <= '0;
      unit_q    <= UNIT_PDM;
      write_q   <= 1'b0;
      request_q <= '0;
      prdata_q  <= '0;
      pready_q  <= 1'b0;
      pslverr_q <= 1'b0;
    end else begin
      state_q   <= state_d;
      target_q  <= target_d;
      index_q   <= index_d;
      unit_q    <= unit_d;
      write_q   <= write_d;
      request_q <= request_d;
      prdata_q  <= prdata_d;
      pready_q  <= pready_d;
      pslverr_q <= pslverr_d;
    end
  end

  for (genvar unit = 0; unit < UNIT_COUNT; unit++) begin : g_request
    assign cfg_req_o[unit] = (unit_q == wci_unit_e'(unit)) ? request_q : '0;
  end

  assign prdata_o = prdata_q;
  assign pready_o = pready_q;
  assign pslverr_o = pslverr_q;

  // register writes at the final edge of the access
  assign complete = pready_q && psel_i && penable_i;
  assign live_write = complete && write_q && !pslverr_q && target_q == TARGET_LIVE;
  assign write_byte0 = pstrb_i[0] ? pwdata_i[7:0] : 8'h00;

  for (genvar index = 0; index < IRQ_COUNT; index++) begin : g_write_mask
    assign write_mask[index] = pstrb_i[index/8];
  end

  assign shadow_write_o = complete && write_q && !pslverr_q && target_q == TARGET_SHADOW;
  assign shadow_word_o  = index_q[WORD_INDEX_W-1:0];
  assign shadow_wdata_o = pwdata_i;
  assign shadow_wstrb_o = pstrb_i;

  // commands
  always_comb begin
    command_d = '0;
    electrode_d = electrode_q;
    commit_request = 1'b0;
    clear_acoustic = 1'b0;
    irq_clear = '0;
    irq_enable_d = irq_enable_q;

    if (live_write) begin
      case (index_q[LiveIndexW-1:0])
        ADDR_CTRL[LiveIndexW+1:2]: begin
          if (pstrb_i[1]) begin
            electrode_d = pwdata_i[CtrlElectrode+:ELECTRODE_W];
          end
          commit_request = write_byte0[CtrlCommit];
          command_d.swap_request = write_byte0[CtrlSwap];
          command_d.telemetry_request = write_byte0[CtrlTelemetry];
        end
        ADDR_IRQ_STATUS[LiveIndexW+1:2]: irq_clear = pwdata_i[IRQ_COUNT-1:0] & write_mask;
        ADDR_IRQ_ENABLE[LiveIndexW+1:2]: begin
          irq_enable_d = (irq_enable_q & ~write_mask) | (pwdata_i[IRQ_COUNT-1:0] & write_mask);
        end
        ADDR_CLEAR[LiveIndexW+1:2]: begin
          command_d.clear_image_error = write_byte0[0];
          command_d.clear_lockout = write_byte0[1];
          command_d.clear_overflow = write_byte0[2];
          command_d.clear_faults = write_byte0[3];
          command_d.clear_compliance = write_byte0[4];
          command_d.clear_telemetry = write_byte0[5];
          clear_acoustic = write_byte0[ClearAcoustic];
        end
        default: ;
      endcase
    end
    command_d.telemetry_electrode = electrode_d;
  end

  // commit request, cleared by the copy
  assign commit_pending_d = (commit_pending_q && !copy_i) || commit_request;
  assign commit_pending_o = commit_pending_q;

  // interrupts and counters
  always_comb begin
    irq_events = '0;
    irq_events[IRQ_IMAGE_ERROR] = tree_status_i.error_event;
    irq_events[IRQ_CHECKER] = stim_status_i.violation_event;
    irq_events[IRQ_TELEMETRY] = link_status_i.telemetry_event;
    irq_events[IRQ_COMPLIANCE] = link_status_i.compliance_event;
    irq_events[IRQ_FAULT] = link_status_i.fault_event;
    irq_events[IRQ_DROP] = link_status_i.drop_event;
    irq_events[IRQ_OVERFLOW] = fft_status_i.overflow_event;
    irq_events[IRQ_BIL_CONFLICT] = bil_status_i.conflict_event;
    irq_events[IRQ_BIL_MISMATCH] = bil_status_i.mismatch_event;
    irq_events[IRQ_BIL_LOCK] = bil_status_i.lock_event;
    irq_events[IRQ_BIL_UNLOCK] = bil_status_i.unlock_event;
    irq_events[IRQ_ACO_OVERLOAD] = aco_status_i.overload_event;
  end

  assign irq_status_d = (irq_status_q & ~irq_clear) | irq_events;
  assign drop_count_d = drop_count_q + CountW'(link_status_i.drop_event && drop_count_q != '1);
  assign frame_count_d = frame_count_q + APB_DATA_W'(frame_start_i);
  assign telemetry_count_d = telemetry_count_q + CountW'(link_status_i.telemetry_event);
  assign discard_count_d = discard_count_q + CountW'(bil_status_i.discard_event &&
                                                     discard_count_q != '1);

  // acoustic counts and sticky bits, an event in the clear cycle is kept
  always_comb begin
    clip_count_d   = clear_acoustic ? '0 : clip_count_q;
    aco_overflow_d = aco_overflow_q && !clear_acoustic;
    aco_overload_d = aco_overload_q && !clear_acoustic;
    if (aco_status_i.clip_event && clip_count_d != '1) begin
      clip_count_d = clip_count_d + 1'b1;
    end
    if (aco_status_i.overflow_event) begin
      aco_overflow_d = 1'b1;
    end
    if (aco_status_i.overload_event) begin
      aco_overload_d = 1'b1;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      commit_pending_q  <= 1'b0;
      electrode_q       <= '0;
      irq_status_q      <= '0;
      irq_enable_q      <= '0;
      irq_q             <= 1'b0;
      drop_count_q      <= '0;
      frame_count_q     <= '0;
      telemetry_count_q <= '0;
      discard_count_q   <= '0;
      clip_count_q      <= '0;
      aco_overflow_q    <= 1'b0;
      aco_overload_q    <= 1'b0;
      command_q         <= '0;
    end else begin
      commit_pending_q  <= commit_pending_d;
      electrode_q       <= electrode_d;
      irq_status_q      <= irq_status_d;
      irq_enable_q      <= irq_enable_d;
      irq_q             <= |(irq_status_d & irq_enable_d);
      drop_count_q      <= drop_count_d;
      frame_count_q     <= frame_count_d;
      telemetry_count_q <= telemetry_count_d;
      discard_count_q   <= discard_count_d;
      clip_count_q      <= clip_count_d;
      aco_overflow_q    <= aco_overflow_d;
      aco_overload_q    <= aco_overload_d;
      command_q         <= command_d;
    end
  end

  // fields shown elsewhere
  logic unused_status;
  assign unused_status = ^{strategy_i.previous, strategy_i.blend, link_status_i.frame_event};

  assign command_o = command_q;
  assign irq_o = irq_q;

  // host protocol
  `WCI_ASSERT(penable_with_psel_a, !penable_i || psel_i, clk_i, rst_ni)
  `WCI_ASSERT(ready_in_access_a, !pready_q || (psel_i && penable_i), clk_i, rst_ni)
  `WCI_ASSERT(access_stable_a, psel_i && penable_i && !pready_q |=> $stable({paddr_i, pwrite_i,
                                                                             pwdata_i, pstrb_i}),
              clk_i, rst_ni)
  `WCI_ASSERT_NEVER(ready_in_reset_a, !rst_ni && pready_o, clk_i, 1'b1)

  // configuration bus
  `WCI_ASSERT_HANDSHAKE(request_handshake_a, request_q.valid, response.ack, request_q, clk_i,
                        rst_ni)
  `WCI_ASSERT(request_state_a, request_q.valid == (state_q == APB_TABLE), clk_i, rst_ni)
  `WCI_ASSERT(ready_state_a, pready_q == (state_q == APB_RESPOND), clk_i, rst_ni)
  `WCI_ASSERT_KNOWN(outputs_known_a, {pready_o, pslverr_o, irq_o, command_o}, clk_i, rst_ni)
  `WCI_COVER(table_wait_c, state_q == APB_TABLE && psel_i && penable_i, clk_i, rst_ni)

endmodule
