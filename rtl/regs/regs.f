rtl/regs/idn_apb_bridge.sv
rtl/regs/idn_regs_irq.sv
rtl/regs/idn_regs.sv
