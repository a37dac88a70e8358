# PHASE TABLE OFFSETS, EXHAUSTIVE OVER PERIOD AND COUNT
TESTS += phm_offsets
phm_offsets.top := tb_phm_offsets
phm_offsets.f := dv/unit/phm/tb_phm_offsets.f

# SENSE FRONT END SMOKE TEST
TESTS += afe_smoke
afe_smoke.top := tb_afe_smoke
afe_smoke.f := dv/unit/afe/tb_afe_smoke.f
afe_smoke.builds := default

# REFERENCE SMOKE TEST
TESTS += ref_smoke
ref_smoke.top := tb_ref_smoke
ref_smoke.f := dv/unit/ref/tb_ref_smoke.f

# SHAPED RAMPS AT EVERY TAPER SHIFT
TESTS += ref_vid_taper
ref_vid_taper.top := tb_ref_smoke
ref_vid_taper.f := dv/unit/ref/tb_ref_smoke.f
ref_vid_taper.args := +vid_taper
