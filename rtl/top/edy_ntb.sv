// Edayur-NTB top level.
//
// Two PCIe controllers meet here, side A and side B. Each side has its own parser,
// translation, ordering queues, egress and error log, and each request path (host A
// into node B, host B into node A) has its own tracker and completion rewriter. We keep
// per-side signals in two-entry arrays indexed by side (0 = A, 1 = B) and build both
// sides in one generate loop, so a wire named oq_tx_post_valid[s] leaves the ordering
// queue of side s toward the egress of the far side.
module edy_ntb
  import edy_pkg::*;
  import edy_sync_pkg::*;
#(
    parameter int unsigned N_WIN     = N_WIN_DEF,
    parameter int unsigned N_LUT     = N_LUT_DEF,
    parameter int unsigned N_TAG     = N_TAG_DEF,
    parameter int unsigned N_LOCK    = N_LOCK_DEF,
    parameter int unsigned SYNC_KIB  = SYNC_KIB_DEF,
    parameter int unsigned BAR2_LOG2 = BAR2_LOG2_DEF
) (
    input logic clk,
    input logic rst_n,

    // Side A receive stream
    input logic                   ctla_edy_rx_valid,
    input logic [BEAT_W-1:0]      ctla_edy_rx_data,
    input logic [ N_SEG-1:0]      ctla_edy_rx_sop,
    input logic [ N_SEG-1:0]      ctla_edy_rx_eop,
    input logic [ N_SEG-1:0][2:0] ctla_edy_rx_eop_dw,
    input logic [ N_SEG-1:0][2:0] ctla_edy_rx_bar,
    input logic [ N_SEG-1:0]      ctla_edy_rx_err,

    // Side A receive credits
    output logic                   edy_ctla_rx_init_done,
    output logic [ HDR_CRED_W-1:0] edy_ctla_rx_ph_init,
    output logic [DATA_CRED_W-1:0] edy_ctla_rx_pd_init,
    output logic [ HDR_CRED_W-1:0] edy_ctla_rx_nph_init,
    output logic [DATA_CRED_W-1:0] edy_ctla_rx_npd_init,
    output logic [  HDR_RET_W-1:0] edy_ctla_rx_ph_return,
    output logic [ DATA_RET_W-1:0] edy_ctla_rx_pd_return,
    output logic [  HDR_RET_W-1:0] edy_ctla_rx_nph_return,
    output logic [ DATA_RET_W-1:0] edy_ctla_rx_npd_return,

    // Side A transmit stream
    output logic                   edy_ctla_tx_valid,
    input  logic                   ctla_edy_tx_ready,
    output logic [BEAT_W-1:0]      edy_ctla_tx_data,
    output logic [ N_SEG-1:0]      edy_ctla_tx_sop,
    output logic [ N_SEG-1:0]      edy_ctla_tx_eop,
    output logic [ N_SEG-1:0][2:0] edy_ctla_tx_eop_dw,
    output logic [ N_SEG-1:0]      edy_ctla_tx_nullify,

    // Side A transmit credits
    input logic [ HDR_CRED_W-1:0] ctla_edy_tx_ph_limit,
    input logic [DATA_CRED_W-1:0] ctla_edy_tx_pd_limit,
    input logic [ HDR_CRED_W-1:0] ctla_edy_tx_nph_limit,
    input logic [DATA_CRED_W-1:0] ctla_edy_tx_npd_limit,
    input logic [ HDR_CRED_W-1:0] ctla_edy_tx_cplh_limit,
    input logic [DATA_CRED_W-1:0] ctla_edy_tx_cpld_limit,
    input logic                   ctla_edy_tx_ph_inf,
    input logic                   ctla_edy_tx_pd_inf,
    input logic                   ctla_edy_tx_nph_inf,
    input logic                   ctla_edy_tx_npd_inf,
    input logic                   ctla_edy_tx_cplh_inf,
    input logic                   ctla_edy_tx_cpld_inf,

    // Side A configuration sideband
    input logic        ctla_edy_cfg_link_up,
    input logic        ctla_edy_cfg_bus_master_en,
    input logic [15:0] ctla_edy_cfg_bdf,
    input logic [ 2:0] ctla_edy_cfg_max_payload,
    input logic [ 2:0] ctla_edy_cfg_max_read_req,
    input logic        ctla_edy_cfg_rcb_128,
    input logic        ctla_edy_cfg_ext_tag_en,
    input logic        ctla_edy_cfg_atomic_req_en,

    // Side A MSI-X requests
    output logic                  edy_ctla_msix_valid,
    input  logic                  ctla_edy_msix_ready,
    output logic [MSIX_VEC_W-1:0] edy_ctla_msix_vector,

    // Side B receive stream
    input logic                   ctlb_edy_rx_valid,
    input logic [BEAT_W-1:0]      ctlb_edy_rx_data,
    input logic [ N_SEG-1:0]      ctlb_edy_rx_sop,
    input logic [ N_SEG-1:0]      ctlb_edy_rx_eop,
    input logic [ N_SEG-1:0][2:0] ctlb_edy_rx_eop_dw,
    input logic [ N_SEG-1:0][2:0] ctlb_edy_rx_bar,
    input logic [ N_SEG-1:0]      ctlb_edy_rx_err,

    // Side B receive credits
    output logic                   edy_ctlb_rx_init_done,
    output logic [ HDR_CRED_W-1:0] edy_ctlb_rx_ph_init,
    output logic [DATA_CRED_W-1:0] edy_ctlb_rx_pd_init,
    output logic [ HDR_CRED_W-1:0] edy_ctlb_rx_nph_init,
    output logic [DATA_CRED_W-1:0] edy_ctlb_rx_npd_init,
    output logic [  HDR_RET_W-1:0] edy_ctlb_rx_ph_return,
    output logic [ DATA_RET_W-1:0] edy_ctlb_rx_pd_return,
    output logic [  HDR_RET_W-1:0] edy_ctlb_rx_nph_return,
    output logic [ DATA_RET_W-1:0] edy_ctlb_rx_npd_return,

    // Side B transmit stream
    output logic                   edy_ctlb_tx_valid,
    input  logic                   ctlb_edy_tx_ready,
    output logic [BEAT_W-1:0]      edy_ctlb_tx_data,
    output logic [ N_SEG-1:0]      edy_ctlb_tx_sop,
    output logic [ N_SEG-1:0]      edy_ctlb_tx_eop,
    output logic [ N_SEG-1:0][2:0] edy_ctlb_tx_eop_dw,
    output logic [ N_SEG-1:0]      edy_ctlb_tx_nullify,

    // Side B transmit credits
    input logic [ HDR_CRED_W-1:0] ctlb_edy_tx_ph_limit,
    input logic [DATA_CRED_W-1:0] ctlb_edy_tx_pd_limit,
    input logic [ HDR_CRED_W-1:0] ctlb_edy_tx_nph_limit,
    input logic [DATA_CRED_W-1:0] ctlb_edy_tx_npd_limit,
    input logic [ HDR_CRED_W-1:0] ctlb_edy_tx_cplh_limit,
    input logic [DATA_CRED_W-1:0] ctlb_edy_tx_cpld_limit,
    input logic                   ctlb_edy_tx_ph_inf,
    input logic                   ctlb_edy_tx_pd_inf,
    input logic                   ctlb_edy_tx_nph_inf,
    input logic                   ctlb_edy_tx_npd_inf,
    input logic                   ctlb_edy_tx_cplh_inf,
    input logic                   ctlb_edy_tx_cpld_inf,

    // Side B configuration sideband
    input logic        ctlb_edy_cfg_link_up,
    input logic        ctlb_edy_cfg_bus_master_en,
    input logic [15:0] ctlb_edy_cfg_bdf,
    input logic [ 2:0] ctlb_edy_cfg_max_payload,
    input logic [ 2:0] ctlb_edy_cfg_max_read_req,
    input logic        ctlb_edy_cfg_rcb_128,
    input logic        ctlb_edy_cfg_ext_tag_en,
    input logic        ctlb_edy_cfg_atomic_req_en,

    // Side B MSI-X requests
    output logic                  edy_ctlb_msix_valid,
    input  logic                  ctlb_edy_msix_ready,
    output logic [MSIX_VEC_W-1:0] edy_ctlb_msix_vector
);

  localparam int unsigned N_SIDE = 2;

  // Controller ports gathered per side
  logic                             ctl_rx_valid     [N_SIDE];
  logic       [    BEAT_W-1:0]      ctl_rx_data      [N_SIDE];
  logic       [     N_SEG-1:0]      ctl_rx_sop       [N_SIDE];
  logic       [     N_SEG-1:0]      ctl_rx_eop       [N_SIDE];
  logic       [     N_SEG-1:0][2:0] ctl_rx_eop_dw    [N_SIDE];
  logic       [     N_SEG-1:0][2:0] ctl_rx_bar       [N_SIDE];
  logic       [     N_SEG-1:0]      ctl_rx_err       [N_SIDE];
  logic                             ctl_tx_ready     [N_SIDE];
  tx_credit_t                       ctl_tx_credit    [N_SIDE];
  cfg_side_t                        ctl_cfg          [N_SIDE];

  logic                             tx_ctl_valid     [N_SIDE];
  logic       [    BEAT_W-1:0]      tx_ctl_data      [N_SIDE];
  logic       [     N_SEG-1:0]      tx_ctl_sop       [N_SIDE];
  logic       [     N_SEG-1:0]      tx_ctl_eop       [N_SIDE];
  logic       [     N_SEG-1:0][2:0] tx_ctl_eop_dw    [N_SIDE];
  logic       [     N_SEG-1:0]      tx_ctl_nullify   [N_SIDE];

  logic                             oq_ctl_init_done [N_SIDE];
  logic       [ HDR_RET_W-1:0]      oq_ctl_ph_return [N_SIDE];
  logic       [DATA_RET_W-1:0]      oq_ctl_pd_return [N_SIDE];
  logic       [ HDR_RET_W-1:0]      oq_ctl_nph_return[N_SIDE];
  logic       [DATA_RET_W-1:0]      oq_ctl_npd_return[N_SIDE];

  // Side A mapping
  assign ctl_rx_valid[0] = ctla_edy_rx_valid;
  assign ctl_rx_data[0] = ctla_edy_rx_data;
  assign ctl_rx_sop[0] = ctla_edy_rx_sop;
  assign ctl_rx_eop[0] = ctla_edy_rx_eop;
  assign ctl_rx_eop_dw[0] = ctla_edy_rx_eop_dw;
  assign ctl_rx_bar[0] = ctla_edy_rx_bar;
  assign ctl_rx_err[0] = ctla_edy_rx_err;
  assign ctl_tx_ready[0] = ctla_edy_tx_ready;
  assign ctl_tx_credit[0] = '{
          ph_limit: ctla_edy_tx_ph_limit,
          pd_limit: ctla_edy_tx_pd_limit,
          nph_limit: ctla_edy_tx_nph_limit,
          npd_limit: ctla_edy_tx_npd_limit,
          cplh_limit: ctla_edy_tx_cplh_limit,
          cpld_limit: ctla_edy_tx_cpld_limit,
          ph_inf: ctla_edy_tx_ph_inf,
          pd_inf: ctla_edy_tx_pd_inf,
          nph_inf: ctla_edy_tx_nph_inf,
          npd_inf: ctla_edy_tx_npd_inf,
          cplh_inf: ctla_edy_tx_cplh_inf,
          cpld_inf: ctla_edy_tx_cpld_inf
      };
  assign ctl_cfg[0] = '{
          link_up: ctla_edy_cfg_link_up,
          bus_master_en: ctla_edy_cfg_bus_master_en,
          bdf: ctla_edy_cfg_bdf,
          max_payload: ctla_edy_cfg_max_payload,
          max_read_req: ctla_edy_cfg_max_read_req,
          rcb_128: ctla_edy_cfg_rcb_128,
          ext_tag_en: ctla_edy_cfg_ext_tag_en,
          atomic_req_en: ctla_edy_cfg_atomic_req_en
      };

  assign edy_ctla_tx_valid = tx_ctl_valid[0];
  assign edy_ctla_tx_data = tx_ctl_data[0];
  assign edy_ctla_tx_sop = tx_ctl_sop[0];
  assign edy_ctla_tx_eop = tx_ctl_eop[0];
  assign edy_ctla_tx_eop_dw = tx_ctl_eop_dw[0];
  assign edy_ctla_tx_nullify = tx_ctl_nullify[0];

  assign edy_ctla_rx_init_done = oq_ctl_init_done[0];
  assign edy_ctla_rx_ph_init = HDR_CRED_W'(PH_ADV);
  assign edy_ctla_rx_pd_init = DATA_CRED_W'(PD_ADV);
  assign edy_ctla_rx_nph_init = HDR_CRED_W'(NPH_ADV);
  assign edy_ctla_rx_npd_init = DATA_CRED_W'(NPD_ADV);
  assign edy_ctla_rx_ph_return = oq_ctl_ph_return[0];
  assign edy_ctla_rx_pd_return = oq_ctl_pd_return[0];
  assign edy_ctla_rx_nph_return = oq_ctl_nph_return[0];
  assign edy_ctla_rx_npd_return = oq_ctl_npd_return[0];

  // Side B mapping
  assign ctl_rx_valid[1] = ctlb_edy_rx_valid;
  assign ctl_rx_data[1] = ctlb_edy_rx_data;
  assign ctl_rx_sop[1] = ctlb_edy_rx_sop;
  assign ctl_rx_eop[1] = ctlb_edy_rx_eop;
  assign ctl_rx_eop_dw[1] = ctlb_edy_rx_eop_dw;
  assign ctl_rx_bar[1] = ctlb_edy_rx_bar;
  assign ctl_rx_err[1] = ctlb_edy_rx_err;
  assign ctl_tx_ready[1] = ctlb_edy_tx_ready;
  assign ctl_tx_credit[1] = '{
          ph_limit: ctlb_edy_tx_ph_limit,
          pd_limit: ctlb_edy_tx_pd_limit,
          nph_limit: ctlb_edy_tx_nph_limit,
          npd_limit: ctlb_edy_tx_npd_limit,
          cplh_limit: ctlb_edy_tx_cplh_limit,
          cpld_limit: ctlb_edy_tx_cpld_limit,
          ph_inf: ctlb_edy_tx_ph_inf,
          pd_inf: ctlb_edy_tx_pd_inf,
          nph_inf: ctlb_edy_tx_nph_inf,
          npd_inf: ctlb_edy_tx_npd_inf,
          cplh_inf: ctlb_edy_tx_cplh_inf,
          cpld_inf: ctlb_edy_tx_cpld_inf
      };
  assign ctl_cfg[1] = '{
          link_up: ctlb_edy_cfg_link_up,
          bus_master_en: ctlb_edy_cfg_bus_master_en,
          bdf: ctlb_edy_cfg_bdf,
          max_payload: ctlb_edy_cfg_max_payload,
          max_read_req: ctlb_edy_cfg_max_read_req,
          rcb_128: ctlb_edy_cfg_rcb_128,
          ext_tag_en: ctlb_edy_cfg_ext_tag_en,
          atomic_req_en: ctlb_edy_cfg_atomic_req_en
      };

  assign edy_ctlb_tx_valid = tx_ctl_valid[1];
  assign edy_ctlb_tx_data = tx_ctl_data[1];
  assign edy_ctlb_tx_sop = tx_ctl_sop[1];
  assign edy_ctlb_tx_eop = tx_ctl_eop[1];
  assign edy_ctlb_tx_eop_dw = tx_ctl_eop_dw[1];
  assign edy_ctlb_tx_nullify = tx_ctl_nullify[1];

  assign edy_ctlb_rx_init_done = oq_ctl_init_done[1];
  assign edy_ctlb_rx_ph_init = HDR_CRED_W'(PH_ADV);
  assign edy_ctlb_rx_pd_init = DATA_CRED_W'(PD_ADV);
  assign edy_ctlb_rx_nph_init = HDR_CRED_W'(NPH_ADV);
  assign edy_ctlb_rx_npd_init = DATA_CRED_W'(NPD_ADV);
  assign edy_ctlb_rx_ph_return = oq_ctl_ph_return[1];
  assign edy_ctlb_rx_pd_return = oq_ctl_pd_return[1];
  assign edy_ctlb_rx_nph_return = oq_ctl_nph_return[1];
  assign edy_ctlb_rx_npd_return = oq_ctl_npd_return[1];

  // MSI-X requests
  logic                  db_ctl_msix_valid [N_SIDE];
  logic                  ctl_db_msix_ready [N_SIDE];
  logic [MSIX_VEC_W-1:0] db_ctl_msix_vector[N_SIDE];

  assign edy_ctla_msix_valid  = db_ctl_msix_valid[0];
  assign edy_ctla_msix_vector = db_ctl_msix_vector[0];
  assign ctl_db_msix_ready[0] = ctla_edy_msix_ready;
  assign edy_ctlb_msix_valid  = db_ctl_msix_valid[1];
  assign edy_ctlb_msix_vector = db_ctl_msix_vector[1];
  assign ctl_db_msix_ready[1] = ctlb_edy_msix_ready;

  // Ingress
  rx_slot_t    [    N_SLOT-1:0]                rxp_xl_slot        [N_SIDE];
  err_evt_t    [    N_SLOT-1:0]                rxp_err_evt        [N_SIDE];
  xl_slot_t    [    N_SLOT-1:0]                xl_oq_slot         [N_SIDE];
  edy_xlate_pkg::xl_steer_t [N_SLOT-1:0]        xl_oq_steer        [N_SIDE];
  err_evt_t    [    N_SLOT-1:0]                xl_err_evt         [N_SIDE];
  reg_req_t                                    regs_xl_req        [N_SIDE];
  logic        [REG_DATA_W-1:0]                xl_regs_rdata      [N_SIDE];

  // Crossing posted toward the far egress
  logic                                        oq_tx_post_valid   [N_SIDE];
  post_hdr_t                                   oq_tx_post_hdr     [N_SIDE];
  logic                                        tx_oq_post_ready   [N_SIDE];
  logic        [           1:0]                oq_tx_row_valid    [N_SIDE];
  row_t        [           1:0]                oq_tx_row          [N_SIDE];
  logic        [           1:0]                oq_tx_row_last     [N_SIDE];
  logic                                        oq_tx_row_tlp_done [N_SIDE];
  logic                                        oq_tx_row_tlp_bad  [N_SIDE];
  logic                                        oq_tx_row_next_bad [N_SIDE];
  logic        [           1:0]                tx_oq_row_pop      [N_SIDE];

  // Local posted FIFO head, split between the register file and the memory
  logic                                        oq_split_post_valid[N_SIDE];
  local_post_t                                 oq_split_post      [N_SIDE];
  logic        [           1:0]                oq_split_row_valid [N_SIDE];
  row_t        [           1:0]                oq_split_row       [N_SIDE];
  logic        [           1:0]                oq_split_row_last  [N_SIDE];
  logic                                        split_oq_post_ready[N_SIDE];
  logic        [           1:0]                split_oq_row_pop   [N_SIDE];
  logic                                        split_oq_post_done [N_SIDE];
  logic                                        split_sync_valid   [N_SIDE];
  local_post_t                                 split_sync_post    [N_SIDE];
  row_t                                        split_sync_row     [N_SIDE];
  logic                                        split_sync_last    [N_SIDE];
  logic                                        sync_split_pop     [N_SIDE];
  logic                                        sync_split_done    [N_SIDE];

  // Local posted toward the register file
  logic                                        oq_regs_post_valid [N_SIDE];
  local_post_t                                 oq_regs_post       [N_SIDE];
  logic        [           1:0]                oq_regs_row_valid  [N_SIDE];
  row_t        [           1:0]                oq_regs_row        [N_SIDE];
  logic        [           1:0]                oq_regs_row_last   [N_SIDE];
  logic                                        regs_oq_post_ready [N_SIDE];
  logic        [           1:0]                regs_oq_row_pop    [N_SIDE];
  logic                                        regs_oq_post_done  [N_SIDE];

  // Non-posted out of the ingress queues
  logic                                        oq_trk_np_valid    [N_SIDE];
  np_req_t                                     oq_trk_np          [N_SIDE];
  logic                                        trk_oq_np_ready    [N_SIDE];
  logic        [           1:0]                oq_trk_np_enq      [N_SIDE];
  logic                                        trk_oq_np_hold     [N_SIDE];
  logic                                        oq_lcq_np_valid    [N_SIDE];
  np_req_t                                     oq_lcq_np          [N_SIDE];
  logic                                        lcq_oq_np_ready    [N_SIDE];
  logic        [           1:0]                oq_lcq_np_enq      [N_SIDE];
  logic                                        lcq_err_flush_done [N_SIDE];
  logic        [           1:0]                oq_trk_inflight_inc[N_SIDE];
  logic        [           1:0][WIN_IDX_W-1:0] oq_trk_inflight_win[N_SIDE];
  logic                                        trk_oq_age_tick    [N_SIDE];
  seq_t                                        oq_seq_count       [N_SIDE];
  seq_t                                        oq_atm_seq         [N_SIDE];
  seq_t                                        oq_seq_next        [N_SIDE];
  seq_t                                        oq_seq_after       [N_SIDE];
  logic                                        oq_err_flush_done  [N_SIDE];

  // Tracker and rewriter, indexed by the requester side
  logic                                        trk_tx_np_valid    [N_SIDE];
  np_out_t                                     trk_tx_np          [N_SIDE];
  logic                                        tx_trk_np_ready    [N_SIDE];
  logic                                        rw_tx_cpl_valid    [N_SIDE];
  cpl_out_t                                    rw_tx_cpl          [N_SIDE];
  logic                                        tx_rw_cpl_ready    [N_SIDE];
  logic        [           1:0]                rw_tx_row_valid    [N_SIDE];
  row_t        [           1:0]                rw_tx_row          [N_SIDE];
  logic        [           1:0]                tx_rw_row_pop      [N_SIDE];
  logic        [           1:0]                rw_tx_abort_valid  [N_SIDE];
  cpl_out_t    [           1:0]                rw_tx_abort        [N_SIDE];
  logic                                        tx_rw_abort_ready  [N_SIDE];
  reg_req_t                                    regs_trk_req       [N_SIDE];
  logic        [REG_DATA_W-1:0]                trk_regs_rdata     [N_SIDE];
  logic        [          15:0]                regs_trk_timeout_us[N_SIDE];
  err_evt_t    [    N_SLOT-1:0]                trk_err_evt        [N_SIDE];
  logic                                        trk_err_flush_done [N_SIDE];
  logic                                        rw_err_flush_done  [N_SIDE];

  // Local completions
  logic                                        lcq_regs_rd_valid  [N_SIDE];
  logic        [REG_ADDR_W-1:0]                lcq_regs_rd_addr   [N_SIDE];
  logic                                        lcq_regs_rd_wide   [N_SIDE];
  logic                                        regs_lcq_rd_valid  [N_SIDE];
  logic        [REG_DATA_W-1:0]                regs_lcq_rd_data   [N_SIDE];
  logic                                        lcq_tx_cpl_valid   [N_SIDE];
  cpl_out_t                                    lcq_tx_cpl         [N_SIDE];
  logic        [           1:0]                lcq_tx_row_valid   [N_SIDE];
  row_t        [           1:0]                lcq_tx_row         [N_SIDE];
  logic                                        tx_lcq_cpl_ready   [N_SIDE];
  logic        [           1:0]                tx_lcq_row_pop     [N_SIDE];
  logic                                        tx_lcq_idle        [N_SIDE];
  logic                                        lcq_sync_valid     [N_SIDE];
  sync_np_t                                    lcq_sync_access    [N_SIDE];
  logic                                        sync_lcq_ready     [N_SIDE];
  logic                                        sync_lcq_rd_valid  [N_SIDE];
  row_t                                        sync_lcq_rd_row    [N_SIDE];

  // Egress and error log
  seq_t                                        tx_posted_sent     [N_SIDE];
  logic                                        atm_tx_post_valid  [N_SIDE];
  post_hdr_t                                   atm_tx_post_hdr    [N_SIDE];
  row_t                                        atm_tx_post_row    [N_SIDE];
  logic                                        atm_oq_seq_take    [N_SIDE];
  logic                                        tx_err_idle        [N_SIDE];
  logic                                        tx_rw_idle         [N_SIDE];
  logic                                        tx_atm_post_ready  [N_SIDE];
  reg_req_t                                    regs_err_req       [N_SIDE];
  logic        [REG_DATA_W-1:0]                err_regs_rdata     [N_SIDE];
  logic                                        err_down           [N_SIDE];
  logic                                        err_msix_req       [N_SIDE];
  reg_req_t                                    regs_db_req        [N_SIDE];
  logic        [REG_DATA_W-1:0]                db_regs_rdata      [N_SIDE];
  seq_t                                        oq_db_seq_count    [N_SIDE];

  for (genvar s = 0; s < N_SIDE; s++) begin : g_side
    localparam int unsigned F = 1 - s;

    edy_rx_parse u_rx_parse (
        .clk                (clk),
        .rst_n              (rst_n),
        .ctl_rxp_valid      (ctl_rx_valid[s]),
        .ctl_rxp_data       (ctl_rx_data[s]),
        .ctl_rxp_sop        (ctl_rx_sop[s]),
        .ctl_rxp_eop        (ctl_rx_eop[s]),
        .ctl_rxp_eop_dw     (ctl_rx_eop_dw[s]),
        .ctl_rxp_bar        (ctl_rx_bar[s]),
        .ctl_rxp_err        (ctl_rx_err[s]),
        .cfg_rxp_link_up    (ctl_cfg[s].link_up),
        .cfg_rxp_max_payload(ctl_cfg[s].max_payload),
        .rxp_xl_slot        (rxp_xl_slot[s]),
        .rxp_err_evt        (rxp_err_evt[s])
    );

    edy_xlate #(
        .N_WIN    (N_WIN),
        .N_LUT    (N_LUT),
        .BAR2_LOG2(BAR2_LOG2),
        .SYNC_KIB (SYNC_KIB)
    ) u_xlate (
        .clk            (clk),
        .rst_n          (rst_n),
        .rxp_xl_slot    (rxp_xl_slot[s]),
        .cfg_xl_far     (ctl_cfg[F]),
        .err_xl_far_down(err_down[F]),
        .regs_xl_req    (regs_xl_req[s]),
        .xl_oq_slot     (xl_oq_slot[s]),
        .xl_oq_steer    (xl_oq_steer[s]),
        .xl_err_evt     (xl_err_evt[s]),
        .xl_regs_rdata  (xl_regs_rdata[s])
    );

    edy_ord_queue u_ord_queue (
        .clk                (clk),
        .rst_n              (rst_n),
        .xl_oq_slot         (xl_oq_slot[s]),
        .xl_oq_steer        (xl_oq_steer[s]),
        .tx_oq_post_ready   (tx_oq_post_ready[F]),
        .tx_oq_row_pop      (tx_oq_row_pop[F]),
        .regs_oq_post_ready (split_oq_post_ready[s]),
        .regs_oq_row_pop    (split_oq_row_pop[s]),
        .regs_oq_post_done  (split_oq_post_done[s]),
        .trk_oq_np_ready    (trk_oq_np_ready[s]),
        .lcq_oq_np_ready    (lcq_oq_np_ready[s]),
        .trk_oq_age_tick    (trk_oq_age_tick[s]),
        .trk_oq_np_hold     (trk_oq_np_hold[s]),
        .err_oq_far_down    (err_down[F]),
        .atm_oq_seq_take    (atm_oq_seq_take[s]),
        .oq_tx_post_valid   (oq_tx_post_valid[s]),
        .oq_tx_post_hdr     (oq_tx_post_hdr[s]),
        .oq_tx_row_valid    (oq_tx_row_valid[s]),
        .oq_tx_row          (oq_tx_row[s]),
        .oq_tx_row_last     (oq_tx_row_last[s]),
        .oq_tx_row_tlp_done (oq_tx_row_tlp_done[s]),
        .oq_tx_row_tlp_bad  (oq_tx_row_tlp_bad[s]),
        .oq_tx_row_next_bad (oq_tx_row_next_bad[s]),
        .oq_regs_post_valid (oq_split_post_valid[s]),
        .oq_regs_post       (oq_split_post[s]),
        .oq_regs_row_valid  (oq_split_row_valid[s]),
        .oq_regs_row        (oq_split_row[s]),
        .oq_regs_row_last   (oq_split_row_last[s]),
        .oq_trk_np_valid    (oq_trk_np_valid[s]),
        .oq_trk_np          (oq_trk_np[s]),
        .oq_trk_np_enq      (oq_trk_np_enq[s]),
        .oq_lcq_np_valid    (oq_lcq_np_valid[s]),
        .oq_lcq_np          (oq_lcq_np[s]),
        .oq_lcq_np_enq      (oq_lcq_np_enq[s]),
        .oq_trk_inflight_inc(oq_trk_inflight_inc[s]),
        .oq_trk_inflight_win(oq_trk_inflight_win[s]),
        .oq_seq_count       (oq_seq_count[s]),
        .oq_atm_seq         (oq_atm_seq[s]),
        .oq_tx_seq_next     (oq_seq_next[s]),
        .oq_tx_seq_after    (oq_seq_after[s]),
        .oq_ctl_init_done   (oq_ctl_init_done[s]),
        .oq_ctl_ph_return   (oq_ctl_ph_return[s]),
        .oq_ctl_pd_return   (oq_ctl_pd_return[s]),
        .oq_ctl_nph_return  (oq_ctl_nph_return[s]),
        .oq_ctl_npd_return  (oq_ctl_npd_return[s]),
        .oq_err_flush_done  (oq_err_flush_done[s])
    );

    edy_tx_arb u_tx_arb (
        .clk               (clk),
        .rst_n             (rst_n),
        .ctl_tx_ready      (ctl_tx_ready[s]),
        .ctl_tx_credit     (ctl_tx_credit[s]),
        .cfg_tx            (ctl_cfg[s]),
        .err_tx_down       (err_down[s]),
        .err_tx_far_down   (err_down[F]),
        .oq_tx_post_valid  (oq_tx_post_valid[F]),
        .oq_tx_post_hdr    (oq_tx_post_hdr[F]),
        .oq_tx_row_valid   (oq_tx_row_valid[F]),
        .oq_tx_row         (oq_tx_row[F]),
        .oq_tx_row_last    (oq_tx_row_last[F]),
        .oq_tx_row_tlp_done(oq_tx_row_tlp_done[F]),
        .oq_tx_row_tlp_bad (oq_tx_row_tlp_bad[F]),
        .oq_tx_row_next_bad(oq_tx_row_next_bad[F]),
        .oq_tx_seq_count   (oq_seq_count[F]),
        .oq_tx_seq_next    (oq_seq_next[F]),
        .oq_tx_seq_after   (oq_seq_after[F]),
        .atm_tx_post_valid (atm_tx_post_valid[F]),
        .atm_tx_post_hdr   (atm_tx_post_hdr[F]),
        .atm_tx_post_row   (atm_tx_post_row[F]),
        .trk_tx_np_valid   (trk_tx_np_valid[F]),
        .trk_tx_np         (trk_tx_np[F]),
        .rw_tx_cpl_valid   (rw_tx_cpl_valid[s]),
        .rw_tx_cpl         (rw_tx_cpl[s]),
        .rw_tx_row_valid   (rw_tx_row_valid[s]),
        .rw_tx_row         (rw_tx_row[s]),
        .rw_tx_abort_valid (rw_tx_abort_valid[s]),
        .rw_tx_abort       (rw_tx_abort[s]),
        .lcq_tx_cpl_valid  (lcq_tx_cpl_valid[s]),
        .lcq_tx_cpl        (lcq_tx_cpl[s]),
        .lcq_tx_row_valid  (lcq_tx_row_valid[s]),
        .lcq_tx_row        (lcq_tx_row[s]),
        .tx_ctl_valid      (tx_ctl_valid[s]),
        .tx_ctl_data       (tx_ctl_data[s]),
        .tx_ctl_sop        (tx_ctl_sop[s]),
        .tx_ctl_eop        (tx_ctl_eop[s]),
        .tx_ctl_eop_dw     (tx_ctl_eop_dw[s]),
        .tx_ctl_nullify    (tx_ctl_nullify[s]),
        .tx_oq_post_ready  (tx_oq_post_ready[s]),
        .tx_oq_row_pop     (tx_oq_row_pop[s]),
        .tx_atm_post_ready (tx_atm_post_ready[s]),
        .tx_trk_np_ready   (tx_trk_np_ready[s]),
        .tx_rw_cpl_ready   (tx_rw_cpl_ready[s]),
        .tx_rw_row_pop     (tx_rw_row_pop[s]),
        .tx_rw_abort_ready (tx_rw_abort_ready[s]),
        .tx_lcq_cpl_ready  (tx_lcq_cpl_ready[s]),
        .tx_lcq_row_pop    (tx_lcq_row_pop[s]),
        .tx_posted_sent    (tx_posted_sent[s]),
        .tx_err_idle       (tx_err_idle[s]),
        .tx_lcq_idle       (tx_lcq_idle[s]),
        .tx_rw_idle        (tx_rw_idle[s])
    );

    edy_lcq #(
        .SYNC_KIB(SYNC_KIB)
    ) u_lcq (
        .clk              (clk),
        .rst_n            (rst_n),
        .oq_lcq_np_valid  (oq_lcq_np_valid[s]),
        .oq_lcq_np        (oq_lcq_np[s]),
        .oq_lcq_np_enq    (oq_lcq_np_enq[s]),
        .err_lcq_down     (err_down[s]),
        .regs_lcq_rd_valid(regs_lcq_rd_valid[s]),
        .regs_lcq_rd_data (regs_lcq_rd_data[s]),
        .sync_lcq_ready   (sync_lcq_ready[s]),
        .sync_lcq_rd_valid(sync_lcq_rd_valid[s]),
        .sync_lcq_rd_row  (sync_lcq_rd_row[s]),
        .oq_lcq_seq_count (oq_seq_count[F]),
        .cfg_lcq          (ctl_cfg[s]),
        .tx_lcq_cpl_ready (tx_lcq_cpl_ready[s]),
        .tx_lcq_row_pop   (tx_lcq_row_pop[s]),
        .tx_lcq_idle      (tx_lcq_idle[s]),
        .lcq_oq_np_ready  (lcq_oq_np_ready[s]),
        .lcq_regs_rd_valid(lcq_regs_rd_valid[s]),
        .lcq_regs_rd_addr (lcq_regs_rd_addr[s]),
        .lcq_regs_rd_wide (lcq_regs_rd_wide[s]),
        .lcq_sync_valid   (lcq_sync_valid[s]),
        .lcq_sync_access  (lcq_sync_access[s]),
        .lcq_tx_cpl_valid (lcq_tx_cpl_valid[s]),
        .lcq_tx_cpl       (lcq_tx_cpl[s]),
        .lcq_tx_row_valid (lcq_tx_row_valid[s]),
        .lcq_tx_row       (lcq_tx_row[s]),
        .lcq_err_flush_done(lcq_err_flush_done[s])
    );

    // Local posted FIFO head toward the register file or the memory
    edy_local_post_split u_local_post_split (
        .clk                  (clk),
        .rst_n                (rst_n),
        .oq_split_post_valid  (oq_split_post_valid[s]),
        .oq_split_post        (oq_split_post[s]),
        .oq_split_row_valid   (oq_split_row_valid[s]),
        .oq_split_row         (oq_split_row[s]),
        .oq_split_row_last    (oq_split_row_last[s]),
        .split_oq_post_ready  (split_oq_post_ready[s]),
        .split_oq_row_pop     (split_oq_row_pop[s]),
        .split_oq_post_done   (split_oq_post_done[s]),
        .split_regs_post_valid(oq_regs_post_valid[s]),
        .split_regs_post      (oq_regs_post[s]),
        .split_regs_row_valid (oq_regs_row_valid[s]),
        .split_regs_row       (oq_regs_row[s]),
        .split_regs_row_last  (oq_regs_row_last[s]),
        .regs_split_post_ready(regs_oq_post_ready[s]),
        .regs_split_row_pop   (regs_oq_row_pop[s]),
        .regs_split_post_done (regs_oq_post_done[s]),
        .split_sync_valid     (split_sync_valid[s]),
        .split_sync_post      (split_sync_post[s]),
        .split_sync_row       (split_sync_row[s]),
        .split_sync_last      (split_sync_last[s]),
        .sync_split_pop       (sync_split_pop[s]),
        .sync_split_done      (sync_split_done[s])
    );

    // Requests of host s into node F: issued on side F, completions back out of side s
    edy_np_path #(
        .N_TAG (N_TAG),
        .N_WIN (N_WIN),
        .N_LOCK(N_LOCK)
    ) u_np_path (
        .clk                (clk),
        .rst_n              (rst_n),
        .oq_trk_np_valid    (oq_trk_np_valid[s]),
        .oq_trk_np          (oq_trk_np[s]),
        .oq_trk_np_enq      (oq_trk_np_enq[s]),
        .tx_trk_np_ready    (tx_trk_np_ready[F]),
        .atm_tx_post_valid  (atm_tx_post_valid[s]),
        .atm_tx_post_hdr    (atm_tx_post_hdr[s]),
        .atm_tx_post_row    (atm_tx_post_row[s]),
        .tx_atm_post_ready  (tx_atm_post_ready[F]),
        .atm_oq_seq_take    (atm_oq_seq_take[s]),
        .oq_atm_seq         (oq_atm_seq[s]),
        .tx_trk_posted_sent (tx_posted_sent[F]),
        .xl_trk_slot        (xl_oq_slot[F]),
        .oqx_trk_seq_count  (oq_seq_count[s]),
        .oqy_trk_seq_count  (oq_seq_count[F]),
        .cfg_trk_req        (ctl_cfg[s]),
        .cfg_trk_cpl        (ctl_cfg[F]),
        .regs_trk_req       (regs_trk_req[s]),
        .regs_trk_timeout_us(regs_trk_timeout_us[s]),
        .oq_trk_inflight_inc(oq_trk_inflight_inc[s]),
        .oq_trk_inflight_win(oq_trk_inflight_win[s]),
        .err_trk_req_down   (err_down[s]),
        .err_trk_cpl_down   (err_down[F]),
        .trk_oq_np_ready    (trk_oq_np_ready[s]),
        .trk_oq_np_hold     (trk_oq_np_hold[s]),
        .trk_tx_np_valid    (trk_tx_np_valid[s]),
        .trk_tx_np          (trk_tx_np[s]),
        .trk_oq_age_tick    (trk_oq_age_tick[s]),
        .trk_regs_rdata     (trk_regs_rdata[s]),
        .trk_err_evt        (trk_err_evt[s]),
        .trk_err_flush_done (trk_err_flush_done[s]),
        .rw_tx_cpl_valid    (rw_tx_cpl_valid[s]),
        .rw_tx_cpl          (rw_tx_cpl[s]),
        .rw_tx_row_valid    (rw_tx_row_valid[s]),
        .rw_tx_row          (rw_tx_row[s]),
        .tx_rw_cpl_ready    (tx_rw_cpl_ready[s]),
        .tx_rw_row_pop      (tx_rw_row_pop[s]),
        .rw_tx_abort_valid  (rw_tx_abort_valid[s]),
        .rw_tx_abort        (rw_tx_abort[s]),
        .tx_rw_abort_ready  (tx_rw_abort_ready[s]),
        .tx_rw_idle         (tx_rw_idle[s]),
        .rw_err_flush_done  (rw_err_flush_done[s])
    );

    // Completion errors of requests issued on side s are logged on side s
    edy_err u_err (
        .clk               (clk),
        .rst_n             (rst_n),
        .rxp_err_evt       (rxp_err_evt[s]),
        .xl_err_evt        (xl_err_evt[s]),
        .trk_err_evt       (trk_err_evt[F]),
        .regs_err_req      (regs_err_req[s]),
        .cfg_err_link_up   (ctl_cfg[s].link_up),
        .oq_err_flush_done (oq_err_flush_done[F]),
        .trk_err_flush_done(trk_err_flush_done[F]),
        .tx_err_idle       (tx_err_idle[s]),
        .lcq_err_flush_done(lcq_err_flush_done[s]),
        .rw_err_flush_done (rw_err_flush_done[s]),
        .err_regs_rdata    (err_regs_rdata[s]),
        .err_down          (err_down[s]),
        .err_msix_req      (err_msix_req[s])
    );
  end : g_side

  // Doorbells, scratchpads and MSI-X, stamped with the posted count toward each side
  assign oq_db_seq_count[0] = oq_seq_count[1];
  assign oq_db_seq_count[1] = oq_seq_count[0];

  edy_doorbell u_doorbell (
      .clk               (clk),
      .rst_n             (rst_n),
      .regs_db_req       (regs_db_req),
      .db_regs_rdata     (db_regs_rdata),
      .oq_db_seq_count   (oq_db_seq_count),
      .tx_db_posted_sent (tx_posted_sent),
      .err_db_msix_req   (err_msix_req),
      .err_db_down       (err_down),
      .db_ctl_msix_valid (db_ctl_msix_valid),
      .ctl_db_msix_ready (ctl_db_msix_ready),
      .db_ctl_msix_vector(db_ctl_msix_vector)
  );

  logic [N_SIDE-1:0] cfg_regs_link_up;
  logic [N_SIDE-1:0] err_regs_down;
  assign cfg_regs_link_up = {ctl_cfg[1].link_up, ctl_cfg[0].link_up};
  assign err_regs_down = {err_down[1], err_down[0]};

  edy_regfile #(
      .N_WIN   (N_WIN),
      .N_LUT   (N_LUT),
      .N_TAG   (N_TAG),
      .N_LOCK  (N_LOCK),
      .SYNC_KIB(SYNC_KIB)
  ) u_regfile (
      .clk                (clk),
      .rst_n              (rst_n),
      .oq_regs_post_valid (oq_regs_post_valid),
      .oq_regs_post       (oq_regs_post),
      .oq_regs_row_valid  (oq_regs_row_valid),
      .oq_regs_row        (oq_regs_row),
      .oq_regs_row_last   (oq_regs_row_last),
      .regs_oq_post_ready (regs_oq_post_ready),
      .regs_oq_row_pop    (regs_oq_row_pop),
      .regs_oq_post_done  (regs_oq_post_done),
      .lcq_regs_rd_valid  (lcq_regs_rd_valid),
      .lcq_regs_rd_addr   (lcq_regs_rd_addr),
      .lcq_regs_rd_wide   (lcq_regs_rd_wide),
      .regs_lcq_rd_valid  (regs_lcq_rd_valid),
      .regs_lcq_rd_data   (regs_lcq_rd_data),
      .regs_xl_req        (regs_xl_req),
      .xl_regs_rdata      (xl_regs_rdata),
      .regs_err_req       (regs_err_req),
      .err_regs_rdata     (err_regs_rdata),
      .regs_db_req        (regs_db_req),
      .db_regs_rdata      (db_regs_rdata),
      .regs_trk_req       (regs_trk_req),
      .trk_regs_rdata     (trk_regs_rdata),
      .regs_trk_timeout_us(regs_trk_timeout_us),
      .cfg_regs_link_up   (cfg_regs_link_up),
      .err_regs_down      (err_regs_down)
  );

  edy_sync_mem #(
      .SYNC_KIB(SYNC_KIB)
  ) u_sync_mem (
      .clk              (clk),
      .rst_n            (rst_n),
      .split_sync_valid (split_sync_valid),
      .split_sync_post  (split_sync_post),
      .split_sync_row   (split_sync_row),
      .split_sync_last  (split_sync_last),
      .sync_split_pop   (sync_split_pop),
      .sync_split_done  (sync_split_done),
      .lcq_sync_valid   (lcq_sync_valid),
      .lcq_sync_access  (lcq_sync_access),
      .sync_lcq_ready   (sync_lcq_ready),
      .sync_lcq_rd_valid(sync_lcq_rd_valid),
      .sync_lcq_rd_row  (sync_lcq_rd_row)
  );

endmodule
