rtl/demapper/sir_demapper_recip_table.v
rtl/demapper/sir_demapper_recip.v
rtl/demapper/sir_demapper_metric.v
rtl/demapper/sir_demapper.v
