[options]
mode prove

[engines]
abc pdr

[script]
read_slang --top bgl_regs_axil_formal bgl_pkg.sv bgl_regs_axil.sv bgl_regs_axil_formal.sv
prep -top bgl_regs_axil_formal

[files]
../../rtl/common/bgl_pkg.sv
../../rtl/top/bgl_regs_axil.sv
bgl_regs_axil_formal.sv
