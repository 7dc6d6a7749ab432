[gold]
read_slang --allow-toplevel-iface-ports --blackboxed-module fakeregfile_128x64 --top tvn_stats \
  gold/rtl/common/tvn_pkg.sv \
  gold/rtl/common/tvn_stats_if.sv \
  gold/rtl/common/tvn_table_if.sv \
  gold/rtl/common/tvn_macro_pkg.sv \
  gold/rtl/common/tvn_ram_1r1w.sv \
  gold/rtl/common/tvn_regfile_macro.sv \
  gold/rtl/macros/fakeregfile_128x64.sv \
  gold/rtl/stats/tvn_stats_group.sv \
  gold/rtl/stats/tvn_stats.sv
prep -flatten -top tvn_stats
memory
opt_clean

[gate]
read_slang --allow-toplevel-iface-ports --blackboxed-module fakeregfile_128x64 --top tvn_stats \
  gate/rtl/common/tvn_pkg.sv \
  gate/rtl/common/tvn_stats_if.sv \
  gate/rtl/common/tvn_table_if.sv \
  gate/rtl/common/tvn_macro_pkg.sv \
  gate/rtl/common/tvn_ram_1r1w.sv \
  gate/rtl/common/tvn_regfile_macro.sv \
  gate/rtl/macros/fakeregfile_128x64.sv \
  gate/rtl/stats/tvn_stats_group.sv \
  gate/rtl/stats/tvn_stats.sv
prep -flatten -top tvn_stats
memory
opt_clean

[match tvn_stats]
# The gate passes a count of 21 into the event stage, so these nets differ while
# every counter agrees. They are left unmatched to keep them inside the counter partitions.
gold-nomatch /event_(valid|index).*/
gold-nomatch /(g_group\[3\]\.u_group\.)?hit_(valid|index).*/
# The group's read port forwards that event to a read of a word outside the
# group whose index also comes to 21, which the read registers never take. The
# word decode stays inside the read partition, so that the group select and
# the index come from the same address.
gold-nomatch /g_group\[3\]\.u_group\.read_(hit|low|carry).*/
gold-nomatch /group_(low|carry).*/
gold-nomatch /word_(in_group|index).*/

[strategy sat]
use sat
depth 2
timeout 60

[strategy sby]
use sby
engine abc pdr
timeout 600
