# Row 39: segment count of the step plan from log_n + MaxLogN, at the MaxLogN
# of every build (16 and 12). Only the low two bits of the sum are kept, and
# they equal those of log_n - MaxLogN whenever MaxLogN is even.
[gold]
read_slang -D SYNTHESIS -I gold/rtl gold/rtl/mk_pkg.sv gold/rtl/mk_fstep_plan.sv mk_fstep_plan_sizes.sv --top mk_fstep_plan_sizes

[gate]
read_slang -D SYNTHESIS -I gate/rtl gate/rtl/mk_pkg.sv gate/rtl/mk_fstep_plan.sv mk_fstep_plan_sizes.sv --top mk_fstep_plan_sizes

[script]
prep -top mk_fstep_plan_sizes

# Only ports and registers are matched. A matched split_log would be cut and
# taken from the gold side in the one partition below, which hides the change.
[match *]
nodefault
gold-match /[a-z_]+_[io]/
gold-match /.*_q/

# Every output in one partition rather than one per bit, which takes
# seconds instead of minutes
[collect *]
group *

[strategy sat]
use sat
depth 5
