[gold]
# Both sides start from reset. width_m1_reg, the run flag and the valid flag of
# the first line stage are left unmatched, so PDR proves that the reset value is
# never read before job_start loads it.
read_slang -D ASG_BEHAVIOURAL_RAM -I gold/rtl --dir-prefix gold/ -f gold/rtl/asg.f --top asg_cost --keep-hierarchy --unroll-limit=1000000
hierarchy -top asg_cost
blackbox *$* asg_cost_lines* %d
flatten
setattr -set init 1'b0 w:u_lines.run_reg
setattr -set init 11'b0 w:width_m1_reg
prep -top asg_cost
rename -hide w:* t:*ff* %co:+[Q] w:* %i %d x:* %d

[gate]
read_slang -D ASG_BEHAVIOURAL_RAM -I gate/rtl --dir-prefix gate/ -f gate/rtl/asg.f --top asg_cost --keep-hierarchy --unroll-limit=1000000
hierarchy -top asg_cost
blackbox *$* asg_cost_lines* %d
flatten
setattr -set init 1'b0 w:u_lines.run_reg
setattr -set init 11'b11111111111 w:width_m1_reg
prep -top asg_cost
rename -hide w:* t:*ff* %co:+[Q] w:* %i %d x:* %d

[match asg_cost]
gold-nomatch width_m1_reg
gate-nomatch width_m1_reg
gold-nomatch u_lines.run_reg
gate-nomatch u_lines.run_reg
gold-nomatch u_lines.p1_valid_reg
gate-nomatch u_lines.p1_valid_reg

[strategy sat]
use sat
depth 5

[strategy pdr]
use sby
engine abc pdr
