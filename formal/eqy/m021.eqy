[gold]
read_slang -D SYNTHESIS -I ../../rtl/common --top lmb_wdata_eqy ../../rtl/pkg/lmb_pkg.sv ../../rtl/common/lmb_fifo.sv ../../rtl/common/lmb_ram_sp.sv fakeram7_64x256_bb.sv ../../rtl/wdata/lmb_secded_enc.sv ../../rtl/wdata/lmb_wdata_stage.sv ../../rtl/wdata/lmb_wdata.sv lmb_wdata_eqy.sv
prep -flatten -top lmb_wdata_eqy
setundef -zero -init

[gate]
exec -expect-return 0 -- python3 ../../scripts/mutants.py apply M021 ../../build/eqy/m021_gate.sv
read_slang -D SYNTHESIS -I ../../rtl/common --top lmb_wdata_eqy ../../rtl/pkg/lmb_pkg.sv ../../rtl/common/lmb_fifo.sv ../../rtl/common/lmb_ram_sp.sv fakeram7_64x256_bb.sv ../../rtl/wdata/lmb_secded_enc.sv ../../rtl/wdata/lmb_wdata_stage.sv ../../build/eqy/m021_gate.sv lmb_wdata_eqy.sv
prep -flatten -top lmb_wdata_eqy
setundef -zero -init

[match *]
gold-nomatch u_dut.fwd_*
gold-nomatch u_dut.u_fwd_out.*
gold-nomatch fwd_done
gold-nomatch u_dut.g_bank_check*

[collect *]
group * \1

[strategy sat]
use sat
depth 2

[strategy pdr]
use sby
engine abc pdr
xprop off
