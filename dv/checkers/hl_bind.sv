`include "hl_defs.vh"

bind hl_tbuf hl_tbuf_checker #(.BANK_TONES(BANK_TONES)) u_tbuf_checker (.*);

bind hl_rot_admit hl_rot_admit_sva u_rot_admit_sva (.*);
bind hl_tbuf hl_tbuf_sva u_tbuf_sva (.*);
bind hl_out hl_out_sva u_out_sva (.*);
bind hl_ctl hl_ctl_sva u_ctl_sva (.*);
bind hl_kbest hl_kbest_checker #(.K_MAX(K_MAX)) u_kbest_checker (.*);
bind hl_llr hl_llr_checker u_llr_checker (.*);
bind hl_enum hl_enum_checker #(.CHILDREN(CHILDREN)) u_enum_checker (.*);
bind hl_kbest_merge hl_kbest_merge_sva #(.K_MAX(K_MAX), .LATENCY(LATENCY)) u_kbest_merge_sva (.*);
