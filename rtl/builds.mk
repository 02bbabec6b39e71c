# Shipped builds: every entry in LINT_TOPS and ELAB_TOPS names a top module,
# and <top>_FILES lists its .f files in order, rtl/common/common.f first.

LINT_TOPS += nks_common_sample
ELAB_TOPS += nks_common_sample
nks_common_sample_FILES := rtl/common/common.f rtl/lint/sample.f

LINT_TOPS += nks_mapper
ELAB_TOPS += nks_mapper
nks_mapper_FILES := rtl/common/common.f rtl/mapper/mapper.f

LINT_TOPS += nks_demapper
ELAB_TOPS += nks_demapper
nks_demapper_FILES := rtl/common/common.f rtl/demapper/demapper.f

LINT_TOPS += nks_fft
ELAB_TOPS += nks_fft
nks_fft_FILES := rtl/common/common.f rtl/fft/fft.f

LINT_TOPS += nks_tx_bits
ELAB_TOPS += nks_tx_bits
nks_tx_bits_FILES := rtl/common/common.f rtl/tx_bits/tx_bits.f

LINT_TOPS += nks_shaper
ELAB_TOPS += nks_shaper
nks_shaper_FILES := rtl/common/common.f rtl/shaper/shaper.f

LINT_TOPS += nks_turbo_dec
ELAB_TOPS += nks_turbo_dec
nks_turbo_dec_FILES := rtl/common/common.f rtl/turbo_dec/turbo_dec.f

LINT_TOPS += nks_rx_back
ELAB_TOPS += nks_rx_back
nks_rx_back_FILES := rtl/common/common.f rtl/rx_back/rx_back.f

LINT_TOPS += nks_chest
ELAB_TOPS += nks_chest
nks_chest_FILES := rtl/common/common.f rtl/chest/chest.f

LINT_TOPS += nks_rx_sync
ELAB_TOPS += nks_rx_sync
nks_rx_sync_FILES := rtl/common/common.f rtl/rx_sync/rx_sync.f

LINT_TOPS += nks_host
ELAB_TOPS += nks_host
nks_host_FILES := rtl/common/common.f rtl/host/host.f

LINT_TOPS += nks_top
ELAB_TOPS += nks_top
nks_top_FILES := rtl/common/common.f rtl/top/top.f

LINT_TOPS += nks_cae
ELAB_TOPS += nks_cae
nks_cae_FILES := rtl/common/common.f rtl/cae/cae.f

LINT_TOPS += nks_tonemap
ELAB_TOPS += nks_tonemap
nks_tonemap_FILES := rtl/common/common.f rtl/tonemap/tonemap.f
