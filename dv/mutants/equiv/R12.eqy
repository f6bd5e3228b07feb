# Cap of a phase search metric

# A metric equal to the cap is replaced by the cap itself.

[gold]
read_slang -I gold/rtl/include gold/rtl/imt_crx_bps_metric.v --top imt_crx_bps_metric
prep -top imt_crx_bps_metric

[gate]
read_slang -I gate/rtl/include gate/rtl/imt_crx_bps_metric.v --top imt_crx_bps_metric
prep -top imt_crx_bps_metric

[strategy sat]
use sat
depth 5
