[gold]
# The pass and job controllers are flattened into asg_regs and the other
# submodules kept as black boxes. The offset pipeline of the left and right
# addresses and the job state are left unmatched, so PDR proves that the
# pipeline has reloaded from the job registers before the job state can reach
# the changeover that reads it.
read_slang -I gold/rtl --dir-prefix gold/ -f gold/rtl/asg.f --top asg_regs --keep-hierarchy
hierarchy -top asg_regs
blackbox *$* *asg_regs_pass* %d *asg_regs_job* %d
flatten
setattr -set init 3'b000 w:u_job.state_reg
prep -top asg_regs
memory_map
techmap t:$shiftx
setundef -zero
opt_clean
rename -hide w:* t:*ff* %co:+[Q] w:* %i %d x:* %d w:advance %d w:load %d

[gate]
read_slang -I gate/rtl --dir-prefix gate/ -f gate/rtl/asg.f --top asg_regs --keep-hierarchy
hierarchy -top asg_regs
blackbox *$* *asg_regs_pass* %d *asg_regs_job* %d
flatten
setattr -set init 3'b000 w:u_job.state_reg
prep -top asg_regs
memory_map
techmap t:$shiftx
setundef -zero
opt_clean
rename -hide w:* t:*ff* %co:+[Q] w:* %i %d x:* %d w:advance %d w:load %d

[match asg_regs]
gold-nomatch u_job.state_reg
gate-nomatch u_job.state_reg
gold-nomatch u_pass.start_offset_reg
gate-nomatch u_pass.start_offset_reg
gold-nomatch u_pass.left_low_reg
gate-nomatch u_pass.left_low_reg
gold-nomatch u_pass.right_low_reg
gate-nomatch u_pass.right_low_reg
gold-nomatch u_pass.next_left_addr_reg
gate-nomatch u_pass.next_left_addr_reg
gold-nomatch u_pass.next_right_addr_reg
gate-nomatch u_pass.next_right_addr_reg

# The pass load and advance also drive boxed submodules. Amending keeps their
# logic, and with it the job state, inside the partitions of the pass
# registers.
[partition asg_regs]
amend advance
amend load

[strategy pdr]
use sby
engine abc pdr
