[tasks]
bmc
cover

[options]
bmc: mode bmc
bmc: depth 22
cover: mode cover
cover: depth 22
multiclock off

[engines]
bmc: smtbmc bitwuzla
cover: smtbmc yices

[script]
read_slang -D FORMAL -D SYNTHESIS -I . -G LIMIT_MAX=7 -G WAIT_MAX=3 --top lmb_cfg_seq_formal lmb_pkg.sv lmb_cfg_pkg.sv lmb_cfg_window.sv lmb_cfg_seq.sv lmb_cfg_seq_formal.sv
prep -top lmb_cfg_seq_formal
flatten
delete -port lmb_cfg_seq_formal/o:*
opt_clean
setundef -zero -init
opt -full

[files]
../rtl/common/lmb_assert.svh
../rtl/pkg/lmb_pkg.sv
../rtl/cfg/lmb_cfg_pkg.sv
../rtl/cfg/lmb_cfg_window.sv
../rtl/cfg/lmb_cfg_seq.sv
lmb_cfg_seq_formal.sv
