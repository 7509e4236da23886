# Engine start-up code

        .section .text.crt0, "ax"
        .globl kn_entry_default
        .type kn_entry_default, @function

# DISPATCH resets to 0, so a class that firmware does not handle lands here and is
# punted with reason 63 rather than running from an arbitrary address.
kn_entry_default:
        li      t0, 0xfe
        .insn r 0x0b, 2, 0, x0, t0, x0
        li      t0, 1
        .insn r 0x0b, 0, 0, x0, t0, x0
        .size kn_entry_default, . - kn_entry_default
