[gold]
# Submodules are the same on both sides, so they stay boxed and eqy compares their inputs.
read_slang -D ASG_BEHAVIOURAL_RAM -I gold/rtl --dir-prefix gold/ -f gold/rtl/asg.f --top asg_sgm --keep-hierarchy
hierarchy -top asg_sgm
blackbox *$*
prep -top asg_sgm

[gate]
read_slang -D ASG_BEHAVIOURAL_RAM -I gate/rtl --dir-prefix gate/ -f gate/rtl/asg.f --top asg_sgm --keep-hierarchy
hierarchy -top asg_sgm
blackbox *$*
prep -top asg_sgm

[strategy sat]
use sat
depth 5
