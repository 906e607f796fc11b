+incdir+${LMB_ROOT}/rtl/common
${LMB_ROOT}/rtl/pkg/lmb_pkg.sv
${LMB_ROOT}/rtl/sched/lmb_sched_pkg.sv
${LMB_ROOT}/rtl/sched/lmb_sched_winner.sv
${LMB_ROOT}/rtl/sched/lmb_sched_bank.sv
${LMB_ROOT}/rtl/sched/lmb_sched_check.sv
${LMB_ROOT}/rtl/sched/lmb_sched_cand.sv
${LMB_ROOT}/rtl/sched/lmb_sched_pick.sv
${LMB_ROOT}/rtl/sched/lmb_sched_issue.sv
${LMB_ROOT}/rtl/sched/lmb_sched_sc.sv
${LMB_ROOT}/rtl/sched/lmb_sched.sv
