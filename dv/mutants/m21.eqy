# cut_enable and enable_close stay unmatched, so the partitions that read them hold both registers
# of both sides. The reset value of cut_enable is seen only in the first cycle after reset, when
# enable_close, also reset, keeps every close time infinite.
[match *]
gold-nomatch cut_enable
gate-nomatch cut_enable
gold-nomatch enable_close
gate-nomatch enable_close
