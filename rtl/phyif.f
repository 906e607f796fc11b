+incdir+${LMB_ROOT}/rtl/common
${LMB_ROOT}/rtl/pkg/lmb_pkg.sv
${LMB_ROOT}/rtl/common/lmb_ram_1r1w.sv
${LMB_ROOT}/rtl/phyif/lmb_phyif_ca.sv
${LMB_ROOT}/rtl/phyif/lmb_phyif_beats.sv
${LMB_ROOT}/rtl/phyif/lmb_phyif_init.sv
${LMB_ROOT}/rtl/phyif/lmb_phyif.sv
