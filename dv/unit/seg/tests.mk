# =============================================================================
# tests.mk: segment store unit tests
# =============================================================================

SEG_FLISTS := rtl/common/common.f rtl/common/prims.f rtl/common/macros.f rtl/seg/seg.f \
  rtl/common/prims_chk.f rtl/seg/seg_chk.f
SEG_TB     := dv/unit/seg/seg_tb.sv

# test name, seed
SEG_TESTS := \
  seg_reverse:41 \
  seg_random:42 \
  seg_holes:43 \
  seg_bytes:44 \
  seg_watermark:45 \
  seg_evict12:46 \
  seg_table:47 \
  seg_errors:48 \
  seg_reset:49 \
  seg_overlap:50 \
  seg_compare1:51 \
  seg_compare3:52 \
  seg_compare64:53 \
  seg_compare12:54 \
  seg_pair:55 \
  seg_compare_reset:56 \
  seg_release:58 \
  seg_pair_run:59 \
  seg_pair_reset:60 \
  seg_attack:61 \
  seg_region:62 \
  seg_burst:63 \
  seg_cut:64 \
  seg_inside:66 \
  seg_order_before:68 \
  seg_order_drop:69 \
  seg_order_wrap:70 \
  seg_order_many:71 \
  seg_order_random:72 \
  seg_inside_run:67 \
  seg_inside_burst:68 \
  seg_inside_reset:69 \
  seg_victim:67 \
  seg_deficit:68 \
  seg_victim_read:73 \
  seg_task_hold:74 \
  seg_slot_note:75 \
  seg_copy_age:76 \
  seg_run_limit:77

define seg_test
TESTS      += $1
$1_TOP     := tb_$1
$1_FLISTS  := $(SEG_FLISTS)
$1_SRCS    := $(SEG_TB) dv/unit/seg/tb_$1.sv
$1_DUT     := hd_seg
$1_SEED    := $2
$1_KNOWN   := $(SEG_KNOWN_$1)
endef

$(foreach test,$(SEG_TESTS),$(eval $(call seg_test,$(word 1,$(subst :, ,$(test))),$(word 2,$(subst :, ,$(test))))))

# The allocator alone, two levels of summary (four groups of 64 words)
TESTS               += seg_chunks
seg_chunks_TOP      := tb_seg_chunks
seg_chunks_FLISTS   := $(SEG_FLISTS)
seg_chunks_SRCS     := dv/formal/seg/hd_seg_chunks_fv_chk.sv dv/unit/seg/tb_seg_chunks.sv
seg_chunks_DUT      := hd_seg_chunks
seg_chunks_SEED     := 57

# The allocator alone at the full size, without the drains
TESTS                    += seg_chunks_full
seg_chunks_full_TOP      := tb_seg_chunks_full
seg_chunks_full_FLISTS   := $(SEG_FLISTS)
seg_chunks_full_SRCS     := dv/formal/seg/hd_seg_chunks_fv_chk.sv dv/unit/seg/tb_seg_chunks.sv \
  dv/unit/seg/tb_seg_chunks_full.sv
seg_chunks_full_DUT      := hd_seg_chunks
seg_chunks_full_SEED     := 78

# The frame store alone, read-back frames freed as a failed read-back frees them
TESTS                  += seg_pbuf_free
seg_pbuf_free_TOP      := tb_seg_pbuf_free
seg_pbuf_free_FLISTS   := rtl/common/common.f rtl/common/prims.f rtl/common/macros.f rtl/pbuf/pbuf.f \
  rtl/common/prims_chk.f rtl/pbuf/pbuf_chk.f
seg_pbuf_free_SRCS     := dv/unit/seg/tb_seg_pbuf_free.sv
seg_pbuf_free_DUT      := hd_pbuf
seg_pbuf_free_SEED     := 65

# The pair stage alone, frames that carry FIN kept and dropped
TESTS                 += seg_pair_fin
seg_pair_fin_TOP      := tb_seg_pair_fin
seg_pair_fin_FLISTS   := $(SEG_FLISTS)
seg_pair_fin_SRCS     := dv/unit/seg/tb_seg_pair_fin.sv
seg_pair_fin_DUT      := hd_seg_pair
seg_pair_fin_SEED     := 79
