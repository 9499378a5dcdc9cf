[gold]
# Only names of registers and ports are kept, so each partition runs from register to register.
read_slang -D ASG_BEHAVIOURAL_RAM -I gold/rtl --dir-prefix gold/ -f gold/rtl/asg.f --top asg_cost_window --keep-hierarchy --unroll-limit=1000000
hierarchy -top asg_cost_window
blackbox *$*
prep -top asg_cost_window
rename -hide w:* t:*ff* %co:+[Q] w:* %i %d x:* %d

[gate]
read_slang -D ASG_BEHAVIOURAL_RAM -I gate/rtl --dir-prefix gate/ -f gate/rtl/asg.f --top asg_cost_window --keep-hierarchy --unroll-limit=1000000
hierarchy -top asg_cost_window
blackbox *$*
prep -top asg_cost_window
rename -hide w:* t:*ff* %co:+[Q] w:* %i %d x:* %d

[strategy sat]
use sat
depth 5
noapply asg_cost_window.ham_reg

# The popcount trees of ham_reg are alike on both sides. ABC hashes them into
# one structure, where the SAT strategy did not finish in 10 minutes.
[strategy pdr]
use sby
engine abc pdr
apply asg_cost_window.ham_reg
