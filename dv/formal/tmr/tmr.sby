# ==============================================================================
# tmr.sby
# Triplicated register and flip-flop array under upsets
# ==============================================================================

[tasks]
reg1               prove register
reg1_noreset       prove register
reg4               prove register
reg4_noreset       prove register
ram                prove array
reg_cover          cover register
reg_cover_noreset  cover register
ram_cover          cover array

[options]
prove: mode prove
prove: timeout 300
cover: mode cover
cover: depth 8
cover: timeout 300

[engines]
prove: abc pdr
cover: smtbmc yices

[script]
reg1:               read_slang -DMRN_BUILD_FORMAL -G WIDTH=1 -G HAS_RESET=1 -G RESET_VALUE=1 mrn_cfg_pkg.sv mrn_tmr_copy.sv mrn_tmr_reg.sv mrn_tmr_reg_fv.sv --top mrn_tmr_reg_fv
reg1_noreset:       read_slang -DMRN_BUILD_FORMAL -G WIDTH=1 -G HAS_RESET=0 mrn_cfg_pkg.sv mrn_tmr_copy.sv mrn_tmr_reg.sv mrn_tmr_reg_fv.sv --top mrn_tmr_reg_fv
reg4:               read_slang -DMRN_BUILD_FORMAL -G WIDTH=4 -G HAS_RESET=1 mrn_cfg_pkg.sv mrn_tmr_copy.sv mrn_tmr_reg.sv mrn_tmr_reg_fv.sv --top mrn_tmr_reg_fv
reg4_noreset:       read_slang -DMRN_BUILD_FORMAL -G WIDTH=4 -G HAS_RESET=0 mrn_cfg_pkg.sv mrn_tmr_copy.sv mrn_tmr_reg.sv mrn_tmr_reg_fv.sv --top mrn_tmr_reg_fv
reg_cover:          read_slang -DMRN_BUILD_FORMAL -G WIDTH=4 -G HAS_RESET=1 mrn_cfg_pkg.sv mrn_tmr_copy.sv mrn_tmr_reg.sv mrn_tmr_reg_fv.sv --top mrn_tmr_reg_fv
reg_cover_noreset:  read_slang -DMRN_BUILD_FORMAL -G WIDTH=4 -G HAS_RESET=0 mrn_cfg_pkg.sv mrn_tmr_copy.sv mrn_tmr_reg.sv mrn_tmr_reg_fv.sv --top mrn_tmr_reg_fv
array:              read_slang -DMRN_BUILD_FORMAL mrn_cfg_pkg.sv mrn_tmr_copy.sv mrn_tmr_reg.sv mrn_tmr_ram.sv mrn_tmr_ram_fv.sv --top mrn_tmr_ram_fv
register:           prep -top mrn_tmr_reg_fv
array:              prep -top mrn_tmr_ram_fv
flatten
memory_map
opt

[files]
$MRN_ROOT/rtl/pkg/mrn_cfg_pkg.sv
$MRN_ROOT/rtl/common/mrn_tmr_reg.sv
$MRN_ROOT/rtl/common/mrn_tmr_ram.sv
$MRN_ROOT/dv/formal/tmr/mrn_tmr_copy.sv
$MRN_ROOT/dv/formal/tmr/mrn_tmr_reg_fv.sv
$MRN_ROOT/dv/formal/tmr/mrn_tmr_ram_fv.sv
