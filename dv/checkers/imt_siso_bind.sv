// SISO decoder checker binds

bind imt_siso imt_siso_checker u_imt_siso_checker (
    .clk            (clk),
    .rst_n          (rst_n),
    .siso_in_valid  (siso_in_valid),
    .siso_in_ctx    (siso_in_ctx),
    .siso_in_col    (siso_in_col),
    .siso_in_group  (siso_in_group),
    .siso_in_pass   (siso_in_pass),
    .siso_in_alpha  (siso_in_alpha),
    .siso_in_beta   (siso_in_beta),
    .siso_in_clip   (siso_in_clip),
    .siso_out_valid (siso_out_valid),
    .siso_out_ctx   (siso_out_ctx),
    .siso_out_col   (siso_out_col),
    .siso_out_group (siso_out_group),
    .siso_out_pass  (siso_out_pass),
    .siso_lane_valid(siso_lane_valid)
);

bind imt_siso_lrp imt_siso_lrp_checker u_imt_siso_lrp_checker (
    .clk        (clk),
    .lrp_load_s2(lrp_load_s2),
    .lrp_load_s3(lrp_load_s3),
    .lrp_load_s4(lrp_load_s4),
    .lrp_sel_l1 (lrp_sel_l1),
    .lrp_sel_l2 (lrp_sel_l2),
    .lrp_sel_l3 (lrp_sel_l3),
    .lrp_sel_l4 (lrp_sel_l4),
    .lrp_sel_l5 (lrp_sel_l5),
    .lrp_sel_l6 (lrp_sel_l6),
    .lrp_sel_l7 (lrp_sel_l7)
);

bind imt_siso_cand imt_siso_cand_checker u_imt_siso_cand_checker (
    .clk                   (clk),
    .cand_load_s7 (cand_load_s7),
    .cand_load_s9 (cand_load_s9),
    .cand_valid_s6(cand_valid_s6),
    .cand_corr_s6 (cand_corr_s6),
    .cand_base_s8 (cand_base_s8),
    .cand_metric  (cand_metric)
);

bind imt_siso_ext imt_siso_ext_checker u_imt_siso_ext_checker (
    .clk         (clk),
    .ext_load_s10(ext_load_s10),
    .ext_load_s11(ext_load_s11),
    .ext_load_s12(ext_load_s12),
    .ext_load_s14(ext_load_s14),
    .ext_load_s15(ext_load_s15),
    .ext_dsel    (ext_dsel),
    .ext_csel    (ext_csel),
    .ext_has     (ext_has),
    .ext_md_s11  (ext_md_s11),
    .ext_mc_s11  (ext_mc_s11),
    .ext_has_s11 (ext_has_s11),
    .ext_wmag    (ext_wmag),
    .ext_amag_s13(ext_amag_s13),
    .ext_xmag    (ext_xmag),
    .ext_xdef_s13(ext_xdef_s13),
    .ext_clip_s13(ext_clip_s13),
    .ext_hit     (ext_hit)
);
