# ============================================================================
# m05.eqy
# Equivalence of mutant m05 over BAR0 port and interrupt unit
# ============================================================================

# Run by scripts/mutants.py prove m05 from a folder that holds the unchanged
# RTL in gold/, the mutated RTL in gate/ and a copy of dv/mutants/

# ----------------------------------------------------------------------------
# Designs
# ----------------------------------------------------------------------------
# The interrupt aggregation and the RAMs are black boxes, because neither sees
# the MSI-X access port and their inputs are proved equal like any other net
[gold]
read_verilog -I gold/rtl/include gold/rtl/common/csh_ffs.v dv/mutants/csh_mut_ram_box.v dv/mutants/csh_mut_agg_box.v
read_verilog -I gold/rtl/include gold/rtl/regs/csh_regs_bar.v gold/rtl/irq/csh_irq.v
read_verilog -I gold/rtl/include dv/mutants/csh_mut_bar_irq.v
prep -top csh_mut_bar_irq
flatten

[gate]
read_verilog -I gate/rtl/include gate/rtl/common/csh_ffs.v dv/mutants/csh_mut_ram_box.v dv/mutants/csh_mut_agg_box.v
read_verilog -I gate/rtl/include gate/rtl/regs/csh_regs_bar.v gate/rtl/irq/csh_irq.v
read_verilog -I gate/rtl/include dv/mutants/csh_mut_bar_irq.v
prep -top csh_mut_bar_irq
flatten

# ----------------------------------------------------------------------------
# Unmatched nets
# ----------------------------------------------------------------------------
# The strobe differs after a read request, so it is not matched. The write
# flag is left unmatched too, so that the strobe and the flag it is used with
# fall into one partition and are proved together over time.
[match csh_mut_bar_irq]
gold-nomatch u_bar.regs_mx_wstrb_q
gold-nomatch u_bar.regs_msix_wstrb
gold-nomatch u_irq.regs_msix_wstrb
gold-nomatch regs_msix_wstrb
gold-nomatch u_irq.irq_acc_full
gold-nomatch u_bar.regs_mx_write_q
gold-nomatch u_bar.regs_msix_write
gold-nomatch u_irq.regs_msix_write
gold-nomatch regs_msix_write

# ----------------------------------------------------------------------------
# Strategies
# ----------------------------------------------------------------------------
# Induction proves the matched partitions. The two partitions that hold both
# copies of the strobe and the flag need an invariant over time, which pdr
# finds, so they are given to pdr alone.
[strategy pdr]
use sby
engine abc pdr
apply csh_mut_bar_irq.u_irq.irq_acc_wr
apply csh_mut_bar_irq.u_irq.irq_acc_rd

[strategy sat]
use sat
depth 5
noapply csh_mut_bar_irq.u_irq.irq_acc_wr
noapply csh_mut_bar_irq.u_irq.irq_acc_rd
