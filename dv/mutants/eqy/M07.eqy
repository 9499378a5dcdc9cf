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
