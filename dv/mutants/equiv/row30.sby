# ============================================================================
# row30.sby : mutant row 30 against the host window and its store client
# ============================================================================
# The request's write flag is read only by the store's host client, and only
# once a request has loaded it. The minimal build changes when the client
# may write a tap, so it has a task of its own. The request and busy flags of
# the window and the client's state are kept whole, and every other register
# output is cut.

[tasks]
l2t4
l8
default
min

[options]
mode prove
timeout 1800

[engines]
abc pdr

[script]
l2t4: read_slang -D CWK_VCE_NUM_LINES=2 -D CWK_VCE_MAX_TONES=4 -D CWK_EQUIV_TOP=cwk_vce_host_path rtl/cwk_vce_regs_host.sv rtl/cwk_vce_pkg.sv rtl/cwk_vce_store_host.sv cwk_vce_host_path.sv cwk_equiv_reset.sv --top cwk_vce_host_path
l8: read_slang -D CWK_VCE_NUM_LINES=8 -D CWK_EQUIV_TOP=cwk_vce_host_path rtl/cwk_vce_regs_host.sv rtl/cwk_vce_pkg.sv rtl/cwk_vce_store_host.sv cwk_vce_host_path.sv cwk_equiv_reset.sv --top cwk_vce_host_path
default: read_slang -D CWK_EQUIV_TOP=cwk_vce_host_path rtl/cwk_vce_regs_host.sv rtl/cwk_vce_pkg.sv rtl/cwk_vce_store_host.sv cwk_vce_host_path.sv cwk_equiv_reset.sv --top cwk_vce_host_path
min: read_slang -D CWK_VCE_JOIN_EN=0 -D CWK_VCE_FEQ_TRACK_EN=0 -D CWK_EQUIV_TOP=cwk_vce_host_path rtl/cwk_vce_regs_host.sv rtl/cwk_vce_pkg.sv rtl/cwk_vce_store_host.sv cwk_vce_host_path.sv cwk_equiv_reset.sv --top cwk_vce_host_path
proc
flatten
select -set kept w:u_regs_host.req_write_q w:u_regs_host.req_q w:u_regs_host.busy_q w:u_store_host.state_q %u %u %u %ci1
script equiv_gold.ys
l2t4: read_slang -D CWK_VCE_NUM_LINES=2 -D CWK_VCE_MAX_TONES=4 -D CWK_EQUIV_TOP=cwk_vce_host_path mutant.sv rtl/cwk_vce_pkg.sv rtl/cwk_vce_store_host.sv cwk_vce_host_path.sv cwk_equiv_reset.sv --top cwk_vce_host_path
l8: read_slang -D CWK_VCE_NUM_LINES=8 -D CWK_EQUIV_TOP=cwk_vce_host_path mutant.sv rtl/cwk_vce_pkg.sv rtl/cwk_vce_store_host.sv cwk_vce_host_path.sv cwk_equiv_reset.sv --top cwk_vce_host_path
default: read_slang -D CWK_EQUIV_TOP=cwk_vce_host_path mutant.sv rtl/cwk_vce_pkg.sv rtl/cwk_vce_store_host.sv cwk_vce_host_path.sv cwk_equiv_reset.sv --top cwk_vce_host_path
min: read_slang -D CWK_VCE_JOIN_EN=0 -D CWK_VCE_FEQ_TRACK_EN=0 -D CWK_EQUIV_TOP=cwk_vce_host_path mutant.sv rtl/cwk_vce_pkg.sv rtl/cwk_vce_store_host.sv cwk_vce_host_path.sv cwk_equiv_reset.sv --top cwk_vce_host_path
proc
flatten
select -set kept w:u_regs_host.req_write_q w:u_regs_host.req_q w:u_regs_host.busy_q w:u_store_host.state_q %u %u %u %ci1
script equiv_gate.ys
script equiv_miter.ys

[files]
rtl ../../../rtl
mutant.sv ../../../build/mutants/equiv/src/30/rtl/cwk_vce_regs_host.sv
cwk_vce_host_path.sv
cwk_equiv_reset.sv
equiv_gold.ys
equiv_gate.ys
equiv_miter.ys
