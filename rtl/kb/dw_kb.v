// ============================================================================
// dw_kb.v: lookup input register and key builder
// ============================================================================

module dw_kb (
    clk,
    rst_n,
    s_lk_tvalid,
    s_lk_tdata,
    s_lk_tuser,
    ss_lk_ready,
    rg_prof_ctrl,
    kb_accept,
    kb_valid,
    kb_key,
    kb_wide,
    kb_prof,
    kb_len,
    kb_sport,
    kb_dport,
    kb_l4v
);

  `include "dw_acl_defs.vh"

  localparam integer MAC_W = 48;
  localparam integer ETYPE_W = 16;
  localparam integer IP6_W = 128;
  localparam integer IP4_W = 32;
  localparam integer PROTO_W = 8;
  localparam integer DSCP_W = 6;
  localparam integer PORT_W = 16;
  localparam integer TCPF_W = 8;
  localparam integer INPORT_W = 8;

  // ==========================================================================
  // Ports
  // ==========================================================================

  input wire clk;
  input wire rst_n;

  input wire s_lk_tvalid;
  /* verilator lint_off UNUSEDSIGNAL */
  // ECN, DEI, the reserved bits and the IP header-valid flags are not key fields
  input wire [LK_DATA_W-1:0] s_lk_tdata;
  /* verilator lint_on UNUSEDSIGNAL */
  input wire [LK_USER_W-1:0] s_lk_tuser;
  input wire ss_lk_ready;
  /* verilator lint_off UNUSEDSIGNAL */
  // bits 3:2 of each profile control are reserved
  input wire [PROFILES*PROF_CTRL_W-1:0] rg_prof_ctrl;
  /* verilator lint_on UNUSEDSIGNAL */

  output wire kb_accept;
  output wire kb_valid;
  output wire [KEY_WIDE_W-1:0] kb_key;
  output wire kb_wide;
  output wire [PROF_W-1:0] kb_prof;
  output wire [LEN_W-1:0] kb_len;
  output wire [PORT_W-1:0] kb_sport;
  output wire [PORT_W-1:0] kb_dport;
  output wire kb_l4v;

  // ==========================================================================
  // Input register
  // ==========================================================================

  reg kb_valid_s1;
  reg [PROF_W-1:0] kb_prof_s1;
  reg [LEN_W-1:0] kb_len_s1;
  reg [MAC_W-1:0] kb_dmac_s1;
  reg [MAC_W-1:0] kb_smac_s1;
  reg [ETYPE_W-1:0] kb_etype_s1;
  reg [VLAN_VID_W-1:0] kb_tci_vid_s1;
  reg [VLAN_PCP_W-1:0] kb_tci_pcp_s1;
  reg [IP6_W-1:0] kb_dip_s1;
  reg [IP6_W-1:0] kb_sip_s1;
  reg [PROTO_W-1:0] kb_proto_s1;
  reg [DSCP_W-1:0] kb_dscp_s1;
  reg [PORT_W-1:0] kb_sport_s1;
  reg [PORT_W-1:0] kb_dport_s1;
  reg [TCPF_W-1:0] kb_tcpf_s1;
  reg [INPORT_W-1:0] kb_inport_s1;
  reg kb_hv_vlan_s1;
  reg kb_hv_l4_s1;
  reg kb_hv_tcp_s1;

  assign kb_accept = s_lk_tvalid & ss_lk_ready;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      kb_valid_s1 <= 1'b0;
    end else begin
      kb_valid_s1 <= kb_accept;
    end
  end

  always @(posedge clk) begin
    if (kb_accept) begin
      kb_prof_s1   <= s_lk_tuser[LK_USER_PROF_LSB+:PROF_W];
      kb_len_s1    <= s_lk_tuser[LK_USER_LEN_LSB+:LEN_W];
      kb_dmac_s1   <= s_lk_tdata[LK_DMAC_LSB+:MAC_W];
      kb_smac_s1   <= s_lk_tdata[LK_SMAC_LSB+:MAC_W];
      kb_etype_s1  <= s_lk_tdata[LK_ETYPE_LSB+:ETYPE_W];
      kb_tci_vid_s1 <= s_lk_tdata[LK_VLAN_LSB+VLAN_VID_LSB+:VLAN_VID_W];
      kb_tci_pcp_s1 <= s_lk_tdata[LK_VLAN_LSB+VLAN_PCP_LSB+:VLAN_PCP_W];
      kb_dip_s1    <= s_lk_tdata[LK_DIP_LSB+:IP6_W];
      kb_sip_s1    <= s_lk_tdata[LK_SIP_LSB+:IP6_W];
      kb_proto_s1  <= s_lk_tdata[LK_PROTO_LSB+:PROTO_W];
      kb_dscp_s1   <= s_lk_tdata[LK_DSCP_LSB+:DSCP_W];
      kb_sport_s1  <= s_lk_tdata[LK_SPORT_LSB+:PORT_W];
      kb_dport_s1  <= s_lk_tdata[LK_DPORT_LSB+:PORT_W];
      kb_tcpf_s1   <= s_lk_tdata[LK_TCPF_LSB+:TCPF_W];
      kb_inport_s1 <= s_lk_tdata[LK_INPORT_LSB+:INPORT_W];
      kb_hv_vlan_s1 <= s_lk_tdata[LK_HVALID_LSB+HV_VLAN];
      kb_hv_l4_s1  <= s_lk_tdata[LK_HVALID_LSB+HV_L4];
      kb_hv_tcp_s1 <= s_lk_tdata[LK_HVALID_LSB+HV_TCP];
    end
  end

  // ==========================================================================
  // Profile read and optional fields
  // ==========================================================================

  wire [PC_KTYPE_W-1:0] kb_ktype_s1;
  wire kb_opt_vlan_s1;
  wire kb_opt_dscp_s1;
  wire kb_opt_tcpf_s1;
  wire kb_opt_inport_s1;
  wire kb_vlan_on_s1;
  wire kb_tcpf_on_s1;
  wire [VLAN_VID_W-1:0] kb_vid_s1;
  wire [VLAN_PCP_W-1:0] kb_pcp_s1;
  wire [DSCP_W-1:0] kb_dscp_opt_s1;
  wire [TCPF_W-1:0] kb_tcpf_opt_s1;
  wire [INPORT_W-1:0] kb_inport_opt_s1;

  assign kb_ktype_s1 = rg_prof_ctrl[kb_prof_s1*PROF_CTRL_W+PC_KTYPE_LSB+:PC_KTYPE_W];
  assign kb_opt_vlan_s1 = rg_prof_ctrl[kb_prof_s1*PROF_CTRL_W+PC_OPT_VLAN];
  assign kb_opt_dscp_s1 = rg_prof_ctrl[kb_prof_s1*PROF_CTRL_W+PC_OPT_DSCP];
  assign kb_opt_tcpf_s1 = rg_prof_ctrl[kb_prof_s1*PROF_CTRL_W+PC_OPT_TCPF];
  assign kb_opt_inport_s1 = rg_prof_ctrl[kb_prof_s1*PROF_CTRL_W+PC_OPT_INPORT];

  assign kb_vlan_on_s1 = kb_opt_vlan_s1 & kb_hv_vlan_s1;
  assign kb_tcpf_on_s1 = kb_opt_tcpf_s1 & kb_hv_tcp_s1;

  assign kb_vid_s1 = kb_vlan_on_s1 ? kb_tci_vid_s1 : {VLAN_VID_W{1'b0}};
  assign kb_pcp_s1 = kb_vlan_on_s1 ? kb_tci_pcp_s1 : {VLAN_PCP_W{1'b0}};
  assign kb_dscp_opt_s1 = kb_opt_dscp_s1 ? kb_dscp_s1 : {DSCP_W{1'b0}};
  assign kb_tcpf_opt_s1 = kb_tcpf_on_s1 ? kb_tcpf_s1 : {TCPF_W{1'b0}};
  assign kb_inport_opt_s1 = kb_opt_inport_s1 ? kb_inport_s1 : {INPORT_W{1'b0}};

  // ==========================================================================
  // Key layouts
  // ==========================================================================

  reg [KEY_WIDE_W-1:0] kb_key4_s1;
  reg [KEY_WIDE_W-1:0] kb_key6_s1;
  reg [KEY_WIDE_W-1:0] kb_keyl2_s1;
  reg [KEY_WIDE_W-1:0] kb_key_s1;

  // IPv4 5-tuple
  always @(*) begin
    kb_key4_s1 = {KEY_WIDE_W{1'b0}};
    kb_key4_s1[K4_SIP_LSB+:IP4_W] = kb_sip_s1[IP4_W-1:0];
    kb_key4_s1[K4_DIP_LSB+:IP4_W] = kb_dip_s1[IP4_W-1:0];
    kb_key4_s1[K4_PROTO_LSB+:PROTO_W] = kb_proto_s1;
    kb_key4_s1[K4_SPORT_LSB+:PORT_W] = kb_sport_s1;
    kb_key4_s1[K4_DPORT_LSB+:PORT_W] = kb_dport_s1;
    kb_key4_s1[K4_DSCP_LSB+:DSCP_W] = kb_dscp_opt_s1;
    kb_key4_s1[K4_TCPF_LSB+:TCPF_W] = kb_tcpf_opt_s1;
    kb_key4_s1[K4_VID_LSB+:VLAN_VID_W] = kb_vid_s1;
    kb_key4_s1[K4_PCP_LSB+:VLAN_PCP_W] = kb_pcp_s1;
    kb_key4_s1[K4_INPORT_LSB+:INPORT_W] = kb_inport_opt_s1;
  end

  // IPv6 5-tuple
  always @(*) begin
    kb_key6_s1 = {KEY_WIDE_W{1'b0}};
    kb_key6_s1[K6_SIP_LSB+:IP6_W] = kb_sip_s1;
    kb_key6_s1[K6_DIP_LSB+:IP6_W] = kb_dip_s1;
    kb_key6_s1[K6_NH_LSB+:PROTO_W] = kb_proto_s1;
    kb_key6_s1[K6_SPORT_LSB+:PORT_W] = kb_sport_s1;
    kb_key6_s1[K6_DPORT_LSB+:PORT_W] = kb_dport_s1;
    kb_key6_s1[K6_DSCP_LSB+:DSCP_W] = kb_dscp_opt_s1;
    kb_key6_s1[K6_TCPF_LSB+:TCPF_W] = kb_tcpf_opt_s1;
    kb_key6_s1[K6_VID_LSB+:VLAN_VID_W] = kb_vid_s1;
    kb_key6_s1[K6_PCP_LSB+:VLAN_PCP_W] = kb_pcp_s1;
    kb_key6_s1[K6_INPORT_LSB+:INPORT_W] = kb_inport_opt_s1;
  end

  // L2
  always @(*) begin
    kb_keyl2_s1 = {KEY_WIDE_W{1'b0}};
    kb_keyl2_s1[KL2_DMAC_LSB+:MAC_W] = kb_dmac_s1;
    kb_keyl2_s1[KL2_SMAC_LSB+:MAC_W] = kb_smac_s1;
    kb_keyl2_s1[KL2_ETYPE_LSB+:ETYPE_W] = kb_etype_s1;
    kb_keyl2_s1[KL2_VID_LSB+:VLAN_VID_W] = kb_vid_s1;
    kb_keyl2_s1[KL2_PCP_LSB+:VLAN_PCP_W] = kb_pcp_s1;
    kb_keyl2_s1[KL2_INPORT_LSB+:INPORT_W] = kb_inport_opt_s1;
    kb_keyl2_s1[KL2_DSCP_LSB+:DSCP_W] = kb_dscp_opt_s1;
    kb_keyl2_s1[KL2_TCPF_LSB+:TCPF_W] = kb_tcpf_opt_s1;
  end

  // The register block refuses key type 3, which would build an all-zero key.
  always @(*) begin
    case (kb_ktype_s1)
      KTYPE_IPV4: kb_key_s1 = kb_key4_s1;
      KTYPE_IPV6: kb_key_s1 = kb_key6_s1;
      KTYPE_L2: kb_key_s1 = kb_keyl2_s1;
      default: kb_key_s1 = {KEY_WIDE_W{1'b0}};
    endcase
  end

  // ==========================================================================
  // Output register
  // ==========================================================================

  reg kb_valid_s2;
  reg [KEY_WIDE_W-1:0] kb_key_s2;
  reg kb_wide_s2;
  reg [PROF_W-1:0] kb_prof_s2;
  reg [LEN_W-1:0] kb_len_s2;
  reg [PORT_W-1:0] kb_sport_s2;
  reg [PORT_W-1:0] kb_dport_s2;
  reg kb_l4v_s2;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      kb_valid_s2 <= 1'b0;
    end else begin
      kb_valid_s2 <= kb_valid_s1;
    end
  end

  always @(posedge clk) begin
    if (kb_valid_s1) begin
      kb_key_s2   <= kb_key_s1;
      kb_wide_s2  <= (kb_ktype_s1 == KTYPE_IPV6);
      kb_prof_s2  <= kb_prof_s1;
      kb_len_s2   <= kb_len_s1;
      kb_sport_s2 <= kb_sport_s1;
      kb_dport_s2 <= kb_dport_s1;
      kb_l4v_s2   <= kb_hv_l4_s1;
    end
  end

  assign kb_valid = kb_valid_s2;
  assign kb_key   = kb_key_s2;
  assign kb_wide  = kb_wide_s2;
  assign kb_prof  = kb_prof_s2;
  assign kb_len   = kb_len_s2;
  assign kb_sport = kb_sport_s2;
  assign kb_dport = kb_dport_s2;
  assign kb_l4v   = kb_l4v_s2;

endmodule
