[gold]
# The mutant widens the zero fill of a concatenation that is cut back to
# the register width, so the SAT strategy proves every register equal.
read_slang -I gold/rtl --dir-prefix gold/ -f gold/rtl/asg.f --top asg_regs_pass --keep-hierarchy
hierarchy -top asg_regs_pass
prep -top asg_regs_pass
memory_map
opt_clean
rename -hide w:* t:*ff* %co:+[Q] w:* %i %d x:* %d

[gate]
read_slang -I gate/rtl --dir-prefix gate/ -f gate/rtl/asg.f --top asg_regs_pass --keep-hierarchy
hierarchy -top asg_regs_pass
prep -top asg_regs_pass
memory_map
opt_clean
rename -hide w:* t:*ff* %co:+[Q] w:* %i %d x:* %d

[strategy pdr]
use sby
engine abc pdr
