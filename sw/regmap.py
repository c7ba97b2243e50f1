#!/usr/bin/env python3
"""Register map and job descriptor layout of Aflao-VPP.

This table is the single source for the software header (sw/afl_vpp_regs.h),
the field tables included by doc/interface.rst, the testbench offsets package
(dv/env/afl_regmap_pkg.sv) and the layout test that checks the RTL package's
descriptor structs against it (dv/unit/pkg/tb_afl_desc_layout.sv).

Run: python3 sw/regmap.py   (rewrites the four generated files)
"""

import os
import sys

ROOT = os.path.dirname(os.path.dirname(os.path.abspath(__file__)))

# ---------------------------------------------------------------------------
# APB registers: (offset, name, access, reset, [(field, lsb, width, note)], note)
# ---------------------------------------------------------------------------
REGS = [
    (0x000, "ID", "RO", 0x41464C56, [("ID", 0, 32, "ASCII AFLV")], "Block identification"),
    (0x004, "VERSION", "RO", 0x00010000, [("MINOR", 0, 16, ""), ("MAJOR", 16, 16, "")],
     "Register map version"),
    (0x008, "BUILD", "RO", None,
     [("NUM_SLOTS", 0, 4, "8 or 4"), ("PPC", 4, 4, "pixels per clock, 4 or 2"),
      ("AXI_BYTES", 8, 8, "AXI data bytes, 32 or 16"), ("TNR", 16, 1, "TNR present"),
      ("MESH", 17, 1, "sparse mesh present"), ("TRACKER_ENTRIES", 18, 6, "32 or 16"),
      ("CACHE_KB", 24, 8, "surface cache size, 64 or 32")],
     "Build parameters"),
    (0x010, "CTRL", "WO", 0, [("ABORT", 0, 1, "write 1 to abort")], "Control, reads as 0"),
    (0x014, "DOORBELL", "WO", 0, [("ADDR_LO", 0, 32, "descriptor address [31:0], bits 4:0 zero")],
     "Pushes {DOORBELL_HI, value} as a job"),
    (0x018, "DOORBELL_HI", "RW", 0, [("ADDR_HI", 0, 8, "descriptor address [39:32]")],
     "Upper address for the next doorbell"),
    (0x01C, "QUEUE_STATUS", "RO", 0,
     [("QUEUED", 0, 3, "jobs waiting, 0 to 4"), ("ACTIVE", 3, 1, "a job is running"),
      ("FULL", 4, 1, "queue full"), ("ABORTING", 5, 1, "abort in progress"),
      ("REPORTS", 8, 4, "reports waiting in the report queue, 0 to 8"),
      ("NEXT_SEQ", 16, 16, "sequence number of the next accepted doorbell")],
     "Queue status"),
    (0x020, "REFUSED", "RO", 0, [("COUNT", 0, 32, "refused doorbell writes")],
     "Doorbell writes refused because the queue was full"),
    (0x030, "LAST_STATUS", "RO", 0,
     [("END_STATE", 0, 2, "0 done, 1 config error, 2 bus error, 3 aborted"),
      ("VALID", 2, 1, "a job has completed since reset"),
      ("ERR_SLOT", 4, 3, "slot of the error"), ("ERR_SLOT_VALID", 7, 1, "error belongs to a slot"),
      ("ERR_CODE", 8, 8, "error code"), ("SEQ", 16, 16, "sequence number of the job")],
     "Status of the last completed job"),
    (0x034, "LAST_TAG", "RO", 0, [("TAG", 0, 32, "JOB_TAG of the descriptor")], "Job tag of the last completed job"),
    (0x038, "LAST_CYCLES", "RO", 0, [("CYCLES", 0, 32, "saturating")], "Cycles of the last completed job"),
    (0x03C, "CYCLE_COUNT", "RO", 0, [("CYCLES", 0, 32, "saturating")], "Cycles of the running job so far"),
    (0x060, "REPORT_STATUS", "RO", 0,
     [("END_STATE", 0, 2, "as LAST_STATUS"), ("VALID", 2, 1, "a report is waiting"),
      ("LOST", 3, 1, "reports were dropped on a full queue since the last pop"),
      ("ERR_SLOT", 4, 3, ""), ("ERR_SLOT_VALID", 7, 1, ""),
      ("ERR_CODE", 8, 8, ""), ("SEQ", 16, 16, "")],
     "Oldest unread job report"),
    (0x064, "REPORT_TAG", "RO", 0, [("TAG", 0, 32, "")], "Job tag of the oldest unread report"),
    (0x068, "REPORT_CYCLES", "RO", 0, [("CYCLES", 0, 32, "")], "Cycles of the oldest unread report"),
    (0x06C, "REPORT_POP", "WO", 0, [("POP", 0, 1, "write 1 to drop the oldest report")],
     "Report queue pop"),
    (0x040, "WARN", "W1C", 0,
     [("UNPACK", 0, 3, "source unpack"), ("FITP_CSC0", 3, 3, "FITP CSC0"),
      ("BITP_CSC1", 6, 3, "BITP CSC1"), ("BLENDER", 9, 3, "blender"),
      ("OCSC0", 12, 3, "OCSC0"), ("OUTPUT", 15, 3, "output stage")],
     "Sticky FP16 warnings, per stage {NaN, negative Inf, positive Inf}"),
    (0x050, "IRQ_RAW", "W1C", 0,
     [("DONE", 0, 1, "a job ended done"), ("ERROR", 1, 1, "a job ended in config or bus error"),
      ("ABORTED", 2, 1, "a job was aborted or queued jobs discarded"),
      ("REFUSED", 3, 1, "a doorbell was refused"), ("WARN", 4, 1, "a WARN bit was newly set")],
     "Interrupt events, before masking"),
    (0x054, "IRQ_MASK", "RW", 0x1F, [("MASK", 0, 5, "1 masks the event")], "Interrupt mask"),
    (0x058, "IRQ_STATUS", "W1C", 0, [("STATUS", 0, 5, "IRQ_RAW & ~IRQ_MASK")],
     "Masked interrupt status, irq is its OR"),
]

ERROR_CODES = [
    (0x00, "NONE", "no error"),
    (0x01, "DESC_BUS", "error response on the descriptor read"),
    (0x02, "TABLE_BUS", "error response on a table read"),
    (0x03, "READ_BUS", "error response on a pixel, mesh or TNR read"),
    (0x04, "WRITE_BUS", "error response on a write"),
    (0x10, "RESERVED_ENUM", "reserved enum value (formats aside)"),
    (0x11, "FORMAT", "pixel format not supported for this use"),
    (0x12, "TARGET_RECT", "target rectangle out of order or outside the output image"),
    (0x13, "SUBFRAME_RECT", "sub-frame rectangle out of order or outside the target"),
    (0x14, "DEST_RECT", "destination rectangle out of order or outside the output image"),
    (0x15, "SOURCE_RECT", "source rectangle out of order or outside the slot image"),
    (0x16, "IMAGE_SIZE", "image larger than its padded surface"),
    (0x17, "ODD_CORNER", "odd rectangle corner on a subsampled format"),
    (0x18, "LINE_SHAPE", "reserved line shape code"),
    (0x19, "FEATURE", "feature missing from this build"),
    (0x1A, "SCALE_STEP", "scale step zero or beyond 4:1"),
    (0x1B, "CONV_RATIO", "2D convolution at other than 1:1"),
    (0x1C, "ALPHA_FILL", "DESTINATION alpha fill on a format without whole alpha bytes"),
    (0x1D, "TNR_CONFIG", "TNR with a target other than the image, sub-frames, or output flip or transpose"),
    (0x1E, "CLEAR_RECT", "clear rectangle out of order"),
    (0x1F, "FP16_FILTER", "FP16 source with the YUV matrix or the EOTF"),
    (0x20, "ALIGNMENT", "plane base or pitch not a multiple of 32 bytes, or pitch too small"),
    (0x21, "MESH_CONFIG", "mesh regions do not add up to the destination, or mesh pitch below its width"),
    (0x22, "COLOR_CHAIN", "color stage enabled without the stage it depends on"),
    (0x23, "FILTER_TAPS", "filter mode or filter length not allowed with the geometry mode"),
]

# ---------------------------------------------------------------------------
# Descriptor. A word is (offset, [(name, lsb, width, sv_member, note)]).
# A wide field is (offset, name, bytes, sv_member, note, kind) with kind
# "u" (unsigned), "s" (signed elements of elem_bytes) or "arr:N:B" (N elements of B bytes).
# sv_member is the path below the section's struct in afl_pkg.
# ---------------------------------------------------------------------------

def rect16(off, prefix, sv, note):
    return [
        (off, [(prefix + "Left", 0, 16, sv + ".left", note), (prefix + "Right", 16, 16, sv + ".right", "exclusive")]),
        (off + 4, [(prefix + "Top", 0, 16, sv + ".top", ""), (prefix + "Bottom", 16, 16, sv + ".bottom", "exclusive")]),
    ]


HEADER = ("header", 0x000, 0x40, [
    (0x00, [("JobTag", 0, 32, "job_tag", "copied to LAST_TAG")]),
])

OUT = ("out", 0x040, 0x100, [
    (0x00, [("OutFlipX", 0, 1, "ctrl.flip_x", ""), ("OutFlipY", 1, 1, "ctrl.flip_y", ""),
            ("OutTranspose", 2, 1, "ctrl.transpose", ""), ("OCsc0MatrixEn", 3, 1, "ctrl.ocsc0_en", ""),
            ("OetfEn", 4, 1, "ctrl.oetf_en", ""), ("OCsc1MatrixEn", 5, 1, "ctrl.ocsc1_en", ""),
            ("OutGInputU16", 7, 1, "ctrl.input_u16", "OETF output is U16, else PW16E2"),
            ("OutGRoundMode", 8, 2, "ctrl.round_mode", "afl_round_e"),
            ("OutGFp16HandleMode", 10, 2, "ctrl.fp16_mode", "afl_fp16_mode_e"),
            ("OutGClampEn", 12, 1, "ctrl.clamp_en", ""), ("OutGWrDisable", 13, 1, "ctrl.wr_disable", "the output planes are not written"),
            ("SubFrameEn", 14, 1, "ctrl.subframe_en", ""),
            ("BlKeepOutMaskedValue", 15, 1, "ctrl.keep_masked", "no effect")]),
    (0x04, [("OutPixelFormat", 0, 10, "fmt.pixel_format", "afl_format_e"),
            ("OutChromaLocHoriz", 10, 2, "fmt.chroma_loc_h", ""),
            ("OutChromaLocVert", 12, 2, "fmt.chroma_loc_v", "")]),
] + rect16(0x08, "TargetRect", "target", "U14") + [
    (0x10, [("OutImgWidth", 0, 16, "img_width", "width minus 1"),
            ("OutImgHeight", 16, 16, "img_height", "height minus 1")]),
    (0x14, [("OutLumaSfcWPad", 0, 16, "luma_wpad", "minus 1, YUV only"),
            ("OutLumaSfcHPad", 16, 16, "luma_hpad", "minus 1, YUV only")]),
    (0x18, [("AlphaFillMode", 0, 3, "alpha.fill_mode", "afl_alpha_fill_e"),
            ("AlphaFillSlot", 3, 4, "alpha.fill_slot", "")]),
    (0x1C, [("BackgroundA", 0, 16, "background.a", "U0.16"), ("BackgroundR", 16, 16, "background.r", "FP16")]),
    (0x20, [("BackgroundG", 0, 16, "background.g", "FP16"), ("BackgroundB", 16, 16, "background.b", "FP16")]),
    (0x24, [("OetfVssLutMode", 0, 2, "oetf.lut_mode", "0 segmented, 1 direct 8-bit"),
            ("OetfVssLutInterp", 2, 1, "oetf.interp", ""), ("OetfVssLutMirror", 3, 1, "oetf.mirror", ""),
            ("OetfDirectRound", 8, 1, "oetf.direct_round", ""),
            ("OetfNoiseThreshold", 9, 6, "oetf.noise_threshold", "U3.3")]),
    (0x28, [("OetfFpNorm", 0, 32, "oetf_fp_norm", "U0.32")]),
    (0x2C, [("OutGRandomSeed", 0, 16, "random_seed", "")]),
    (0x30, "OCsc0MatCoeff", 48, "ocsc0", "S5.16, [3][4] row major", "arr:12:4"),
    (0x60, "OCsc1MatCoeff", 48, "ocsc1", "S5.16, [3][4] row major", "arr:12:4"),
    (0x90, [("OutGClampRMin", 0, 16, "clamp.r_min", ""), ("OutGClampRMax", 16, 16, "clamp.r_max", "")]),
    (0x94, [("OutGClampGMin", 0, 16, "clamp.g_min", ""), ("OutGClampGMax", 16, 16, "clamp.g_max", "")]),
    (0x98, [("OutGClampBMin", 0, 16, "clamp.b_min", ""), ("OutGClampBMax", 16, 16, "clamp.b_max", "")]),
] + rect16(0x9C, "SubFrameRect", "subframe", "U14") + [
    (0xA4, [("OutgSrcSel", 0, 3, "hub.outg_src", "afl_outhub_e"), ("TnrSrcSel", 6, 3, "hub.tnr_src", "afl_outhub_e")]),
    (0xA8, [("WeightOut", 0, 3, "weight.out", "write arbiter weight"),
            ("WeightTnr", 3, 3, "weight.tnr", ""), ("WeightAlpha", 6, 3, "weight.alpha", "")]),
    (0xB0, "OutPlane0Addr", 8, "plane_addr[0]", "byte address, 32-byte aligned", "u"),
    (0xB8, "OutPlane1Addr", 8, "plane_addr[1]", "", "u"),
    (0xC0, "OutPlane2Addr", 8, "plane_addr[2]", "", "u"),
    (0xC8, [("OutPlane0Pitch", 0, 32, "plane_pitch[0]", "bytes, multiple of 32")]),
    (0xCC, [("OutPlane1Pitch", 0, 32, "plane_pitch[1]", "")]),
    (0xD0, [("OutPlane2Pitch", 0, 32, "plane_pitch[2]", "")]),
    (0xD4, [("OutChromaSfcWPad", 0, 16, "chroma_wpad", "minus 1, YUV only"),
            ("OutChromaSfcHPad", 16, 16, "chroma_hpad", "minus 1, YUV only")]),
    (0xD8, "OetfCurveAddr", 8, "oetf_curve_addr", "OETF curve, 513 entries", "u"),
    (0xE0, "FitpCurveAddr", 8, "fitp_curve_addr", "PQ curve of the job, 513 entries", "u"),
    (0xE8, "BitpCurveAddr", 8, "bitp_curve_addr", "inverse PQ curve of the job, 513 entries", "u"),
])

CLEAR = ("clear_rect", 0x140, 0x40,
         sum([rect16(0x00 + 8 * i, "ClearRect%d" % i, "[%d]" % i, "U14") for i in range(8)], []))

TNR = ("tnr", 0x180, 0x180, [
    (0x00, [("TnrEn", 0, 1, "ctrl.enable", ""), ("AlphaBlend", 1, 1, "ctrl.alpha_blend", ""),
            ("BetaBlend", 2, 1, "ctrl.beta_blend", ""), ("BilateralRange", 3, 1, "ctrl.bilateral_range", ""),
            ("BilateralDomain", 4, 1, "ctrl.bilateral_domain", ""), ("AlphaSmooth", 5, 1, "ctrl.alpha_smooth", ""),
            ("AlphaTempRestrict", 6, 1, "ctrl.alpha_temp_restrict", ""), ("AlphaClip", 7, 1, "ctrl.alpha_clip", ""),
            ("AlphaFastRecoverLutEn", 8, 1, "ctrl.fast_recover", ""), ("LegacyModeEn", 9, 1, "ctrl.legacy", ""),
            ("PowerSave8BEn", 10, 1, "ctrl.power_save_8b", "")]),
    (0x04, [("TnrOutFormat", 0, 10, "out.pixel_format", "afl_format_e"),
            ("TnrBitDepthUpConvMode", 16, 2, "out.bit_pad_mode", "afl_bit_pad_e"),
            ("TnrOutGRoundMode", 18, 2, "out.round_mode", "afl_round_e"),
            ("TnrOutChromaLocHoriz", 20, 2, "out.chroma_loc_h", ""),
            ("TnrOutChromaLocVert", 22, 2, "out.chroma_loc_v", ""),
            ("TnrAlphaRoundMode", 24, 1, "out.alpha_round", ""), ("TnrBetaRoundMode", 25, 1, "out.beta_round", "")]),
    (0x08, [("SadWeightLuma", 0, 6, "sad.weight_luma", "U1.5"), ("SadMultipler", 6, 6, "sad.multiplier", "U3.3")]),
    (0x0C, [("AlphaTempIncCap", 0, 11, "alpha.temp_inc_cap", "U1.10"), ("AlphaScaleIir", 11, 11, "alpha.scale_iir", "U1.10")]),
    (0x10, [("AlphaMaxLuma", 0, 11, "alpha.max_luma", "U1.10"), ("AlphaMinLuma", 11, 11, "alpha.min_luma", "U1.10")]),
    (0x14, [("AlphaMaxChroma", 0, 11, "alpha.max_chroma", "U1.10"), ("AlphaMinChroma", 11, 11, "alpha.min_chroma", "U1.10")]),
    (0x18, [("BetaMax", 0, 11, "beta.max", "U1.10"), ("BetaMin", 11, 11, "beta.min", "U1.10")]),
    (0x1C, [("BetaX1", 0, 11, "beta.x1", "U1.10"), ("BetaX2", 11, 11, "beta.x2", "U1.10")]),
    (0x20, [("BetaCalcStep", 0, 11, "beta.step", "U6.5")]),
    (0x24, [("BilateralRangeLumaShift", 0, 4, "range_shift.luma", ""),
            ("BilateralRangeChromaShift", 4, 4, "range_shift.chroma", "")]),
    (0x28, "BilateralDomainCoeffTable", 12, "domain_coeff", "U8 x 12, luma c0..c5 then chroma c0..c5", "arr:12:1"),
    (0x34, "AlphaLutValue", 18, "alpha_lut", "U1.10 in 16 bits x 9", "arr:9:2"),
    (0x50, "TnrOutPlane0Addr", 8, "plane_addr[0]", "TNR frame planes", "u"),
    (0x58, "TnrOutPlane1Addr", 8, "plane_addr[1]", "", "u"),
    (0x60, "TnrOutPlane2Addr", 8, "plane_addr[2]", "", "u"),
    (0x68, [("TnrOutPlane0Pitch", 0, 32, "plane_pitch[0]", "")]),
    (0x6C, [("TnrOutPlane1Pitch", 0, 32, "plane_pitch[1]", "")]),
    (0x70, [("TnrOutPlane2Pitch", 0, 32, "plane_pitch[2]", "")]),
    (0x78, "PrevPlane0Addr", 8, "prev_addr[0]", "previous TNR frame planes", "u"),
    (0x80, "PrevPlane1Addr", 8, "prev_addr[1]", "", "u"),
    (0x88, "PrevPlane2Addr", 8, "prev_addr[2]", "", "u"),
    (0x90, [("PrevPlane0Pitch", 0, 32, "prev_pitch[0]", "")]),
    (0x94, [("PrevPlane1Pitch", 0, 32, "prev_pitch[1]", "")]),
    (0x98, [("PrevPlane2Pitch", 0, 32, "prev_pitch[2]", "")]),
    (0xA0, "AlphaAddr", 8, "alpha_addr", "alpha surface written, U16 per pixel", "u"),
    (0xA8, "PrevAlphaAddr", 8, "prev_alpha_addr", "previous alpha surface", "u"),
    (0xB0, [("AlphaPitch", 0, 32, "alpha_pitch", "both alpha surfaces")]),
    (0xB8, "ApronAddr", 8, "apron_addr", "apron scratch surface", "u"),
    (0xC0, [("ApronPitch", 0, 32, "apron_pitch", "")]),
    (0xC8, "AlphaRecoverLutValue", 18, "recover_lut", "U1.10 in 16 bits x 9, fast recovery cap", "arr:9:2"),
    (0xDC, [("TnrOutLumaSfcWPad", 0, 16, "luma_wpad", "minus 1, YUV TNR and previous frames"),
            ("TnrOutLumaSfcHPad", 16, 16, "luma_hpad", "minus 1")]),
    (0xE0, [("TnrOutChromaSfcWPad", 0, 16, "chroma_wpad", "minus 1, YUV TNR and previous frames"),
            ("TnrOutChromaSfcHPad", 16, 16, "chroma_hpad", "minus 1")]),
    (0x100, "BilateralRangeLumaTable", 64, "range_luma", "U8 x 64", "arr:64:1"),
    (0x140, "BilateralRangeChromaTable", 64, "range_chroma", "U8 x 64", "arr:64:1"),
])

FILTER = ("filter", 0x300, 0x100, [
    (0x00, [("FilterOverride", 0, 1, "coef_override", "scaler tables instead of the defaults")]),
    (0x04, [("Log2CoeffSum", 0, 4, "conv.log2_coeff_sum", ""),
            ("FilterAdjustFactor", 4, 9, "conv.adjust_factor", "U1.8")]),
    (0x08, [("EdgeEnhanceEn", 0, 3, "conv.edge_enhance_en", "per component"),
            ("FilterThreshLow", 3, 12, "conv.thresh_low", ""), ("FilterThreshHigh", 15, 12, "conv.thresh_high", "")]),
    (0x10, "GeoFilterCoeff", 136, "ldc_coeff", "S10 in int16, [17 phases][4 taps]", "arr:68:2"),
    (0x98, "GeoFilterCoeff2D", 12, "conv_coeff", "S10 in int16, c0..c5", "arr:6:2"),
])


def slot_words():
    w = [
        (0x00, [("SlotEnable", 0, 1, "ctrl.enable", ""), ("SlotFlipX", 1, 1, "ctrl.flip_x", ""),
                ("SlotFlipY", 2, 1, "ctrl.flip_y", ""), ("SlotTranspose", 3, 1, "ctrl.transpose", ""),
                ("GeoTranMode", 4, 2, "ctrl.geo_mode", "afl_geo_mode_e"), ("IPTMode", 6, 1, "ctrl.ipt_mode", ""),
                ("FmtMatEn", 7, 1, "ctrl.fmt_mat_en", ""), ("EotfEn", 8, 1, "ctrl.eotf_en", ""),
                ("FitpCsc0MatEn", 9, 1, "ctrl.fitp_csc0_en", ""), ("FitpLutEn", 10, 1, "ctrl.fitp_lut_en", ""),
                ("FitpCsc1MatEn", 11, 1, "ctrl.fitp_csc1_en", ""), ("BitpCsc0MatEn", 12, 1, "ctrl.bitp_csc0_en", ""),
                ("BitpLutEn", 13, 1, "ctrl.bitp_lut_en", ""), ("BitpCsc1MatEn", 14, 1, "ctrl.bitp_csc1_en", ""),
                ("ToneMapEn", 15, 1, "ctrl.tone_map_en", ""), ("SCOutputU16", 16, 1, "ctrl.sc_output_u16", "no effect"),
                ("SCFp16HandleMode", 17, 2, "ctrl.fp16_mode", "afl_fp16_mode_e"),
                ("PxlgFilterBypassEn", 19, 1, "ctrl.filter_bypass", ""),
                ("CupsOutputClampMode", 20, 1, "ctrl.cups_clamp_mode", ""),
                ("PxlgOutputClampMode", 21, 1, "ctrl.pxlg_clamp_mode", ""),
                ("CupsCoeffOverride", 22, 1, "ctrl.cups_coeff_override", ""),
                ("BitDepthUpConvMode", 23, 2, "ctrl.bit_pad_mode", "afl_bit_pad_e"),
                ("PxlgFilterMode", 25, 2, "ctrl.filter_mode", "afl_filter_mode_e"),
                ("SrcMaskPixelFillMode", 27, 1, "ctrl.src_mask_fill", ""),
                ("Cups8bClamp", 28, 1, "ctrl.cups_8b_clamp", "")]),
        (0x04, [("ClearRectMask", 0, 8, "clear_rect_mask", "")]),
        (0x08, [("SlotPixelFormat", 0, 10, "fmt.pixel_format", "afl_format_e"),
                ("SlotChromaLocHoriz", 10, 2, "fmt.chroma_loc_h", ""),
                ("SlotChromaLocVert", 12, 2, "fmt.chroma_loc_v", ""),
                ("SlotCacheWidth", 20, 3, "fmt.line_shape", "afl_line_shape_e")]),
        (0x10, [("SourceRectLeft", 0, 32, "src_rect.left", "U14.16")]),
        (0x14, [("SourceRectRight", 0, 32, "src_rect.right", "U14.16, exclusive")]),
        (0x18, [("SourceRectTop", 0, 32, "src_rect.top", "U14.16")]),
        (0x1C, [("SourceRectBottom", 0, 32, "src_rect.bottom", "U14.16, exclusive")]),
    ] + rect16(0x20, "DestRect", "dst_rect", "U14") + [
        (0x28, [("SlotImgWidth", 0, 16, "img_width", "minus 1"), ("SlotImgHeight", 16, 16, "img_height", "minus 1")]),
        (0x2C, [("SlotLumaSfcWPad", 0, 16, "luma_wpad", "minus 1"), ("SlotLumaSfcHPad", 16, 16, "luma_hpad", "minus 1")]),
        (0x30, [("SlotChromaSfcWPad", 0, 16, "chroma_wpad", "minus 1"),
                ("SlotChromaSfcHPad", 16, 16, "chroma_hpad", "minus 1")]),
        (0x34, [("FilterLengthY", 0, 2, "sclr.length_y", "afl_filter_len_e"),
                ("FilterLengthX", 2, 2, "sclr.length_x", "afl_filter_len_e"),
                ("ChromaUpLengthY", 4, 2, "sclr.chroma_length_y", "afl_filter_len_e"),
                ("ChromaUpLengthX", 6, 2, "sclr.chroma_length_x", "afl_filter_len_e"),
                ("FrameFormat", 8, 4, "sclr.frame_format", "no effect"),
                ("DetailFltClamp", 16, 12, "sclr.detail_clamp", "no effect")]),
        (0x38, [("FilterNoise", 0, 16, "strength.noise", "no effect"),
                ("FilterDetail", 16, 16, "strength.detail", "no effect")]),
        (0x3C, [("ChromaNoise", 0, 16, "strength.chroma_noise", "no effect"),
                ("ChromaDetail", 16, 16, "strength.chroma_detail", "no effect")]),
        (0x40, [("StepX", 0, 32, "step_x", "U14.16 source pixels per destination pixel")]),
        (0x44, [("StepY", 0, 32, "step_y", "U14.16")]),
        (0x48, [("log2HorSpace_0", 0, 3, "mesh.space[0].hor", ""), ("log2VerSpace_0", 3, 3, "mesh.space[0].ver", ""),
                ("log2HorSpace_1", 6, 3, "mesh.space[1].hor", ""), ("log2VerSpace_1", 9, 3, "mesh.space[1].ver", ""),
                ("log2HorSpace_2", 12, 3, "mesh.space[2].hor", ""), ("log2VerSpace_2", 15, 3, "mesh.space[2].ver", ""),
                ("log2HorSpace_3", 18, 3, "mesh.space[3].hor", ""), ("log2VerSpace_3", 21, 3, "mesh.space[3].ver", ""),
                ("HorRegionNum", 24, 2, "mesh.hor_region_num", "regions minus 1"),
                ("VerRegionNum", 26, 2, "mesh.ver_region_num", "regions minus 1")]),
        (0x4C, [("EotfVssLutMode", 0, 2, "eotf.lut_mode", "0 segmented, 1 direct 8-bit"),
                ("EotfVssLutInterp", 2, 1, "eotf.interp", ""), ("EotfVssLutMirror", 3, 1, "eotf.mirror", ""),
                ("EotfValidEntryNum", 8, 10, "eotf.valid_entries", ""),
                ("EotfDirectRound", 18, 1, "eotf.direct_round", "")]),
        (0x50, [("FitpLutInterp", 0, 1, "fitp.interp", ""), ("FitpLutMirror", 1, 1, "fitp.mirror", ""),
                ("FitpLutTfsel", 2, 2, "fitp.tfsel", "")]),
        (0x54, [("BitpLutInterp", 0, 1, "bitp.interp", ""), ("BitpLutMirror", 1, 1, "bitp.mirror", ""),
                ("BitpLutTfsel", 2, 2, "bitp.tfsel", ""), ("BitpCsc1NoiseThreshold", 4, 6, "bitp.noise_threshold", "U3.3"),
                ("BitpLutFpScale", 16, 16, "bitp.fp_scale", "FP16")]),
        (0x58, [("ToneMapVssLutInterp", 2, 1, "tm.interp", ""), ("ToneMapCcFactormode", 8, 2, "tm.cc_mode", ""),
                ("ToneMapValidEntryNum", 10, 11, "tm.valid_entries", "")]),
        (0x5C, [("Tmo_lt_end", 0, 16, "tm.lt_end", ""), ("Tmo_mt_start", 16, 16, "tm.mt_start", "")]),
        (0x60, [("Tmo_mt_end", 0, 16, "tm.mt_end", ""), ("Tmo_ht_start", 16, 16, "tm.ht_start", "")]),
    ]
    for i, reg in enumerate(("lt", "mt", "ht")):
        w.append((0x64 + 4 * i, [("Tmo_%s_cc_weight0" % reg, 0, 9, "tm.%s.weight0" % reg, "U1.8"),
                                 ("Tmo_%s_cc_weight1" % reg, 9, 9, "tm.%s.weight1" % reg, "U1.8"),
                                 ("Tmo_%s_cc_threshold" % reg, 18, 8, "tm.%s.threshold" % reg, "U0.8")]))
    w += [
        (0x70, [("AlphaK1", 0, 16, "blend.k1", "U0.16"), ("AlphaK2", 16, 16, "blend.k2", "U0.16")]),
        (0x74, [("OverrideA", 0, 16, "blend.override_a", "U0.16"), ("OverrideR", 16, 16, "blend.override_r", "FP16")]),
        (0x78, [("OverrideG", 0, 16, "blend.override_g", "FP16"), ("OverrideB", 16, 16, "blend.override_b", "FP16")]),
        (0x7C, [("SrcFactCMatchSelect", 0, 3, "blend.src_fact_c", "afl_src_fact_c_e"),
                ("DstFactCMatchSelect", 3, 3, "blend.dst_fact_c", "afl_dst_fact_c_e"),
                ("SrcFactAMatchSelect", 6, 3, "blend.src_fact_a", "afl_src_fact_a_e"),
                ("DstFactAMatchSelect", 9, 3, "blend.dst_fact_a", "afl_dst_fact_a_e"),
                ("UseOverrideR", 12, 1, "blend.use_override_r", ""), ("UseOverrideG", 13, 1, "blend.use_override_g", ""),
                ("UseOverrideB", 14, 1, "blend.use_override_b", ""), ("UseOverrideA", 15, 1, "blend.use_override_a", ""),
                ("MaskR", 16, 1, "blend.mask_r", ""), ("MaskG", 17, 1, "blend.mask_g", ""),
                ("MaskB", 18, 1, "blend.mask_b", ""), ("MaskA", 19, 1, "blend.mask_a", "")]),
        (0x80, "PerspectiveMatrix", 36, "persp", "9 x int32, see the perspective format", "arr:9:4"),
        (0xA8, "Plane0Addr", 8, "plane_addr[0]", "luma or packed plane", "u"),
        (0xB0, "Plane1Addr", 8, "plane_addr[1]", "UV or U plane", "u"),
        (0xB8, "Plane2Addr", 8, "plane_addr[2]", "V plane", "u"),
        (0xC0, [("Plane0Pitch", 0, 32, "plane_pitch[0]", "bytes, multiple of 32")]),
        (0xC4, [("Plane1Pitch", 0, 32, "plane_pitch[1]", "")]),
        (0xC8, [("Plane2Pitch", 0, 32, "plane_pitch[2]", "")]),
        (0xD0, "EotfCurveAddr", 8, "eotf_curve_addr", "EOTF curve, 513 entries", "u"),
        (0xD8, "ToneCurveAddr", 8, "tone_curve_addr", "tone curve, 1,025 entries", "u"),
        (0xE0, "ScalerCoeffAddr", 8, "scaler_coeff_addr", "scaler coefficient table", "u"),
        (0xE8, "MeshAddr", 8, "mesh_addr", "sparse mesh points", "u"),
        (0xF0, "FmtMatCoeff", 48, "fmt_mat", "S5.16, [3][4] row major", "arr:12:4"),
        (0x120, "FitpCsc0MatCoeff", 48, "fitp_csc0", "S5.16", "arr:12:4"),
        (0x150, "FitpCsc1MatCoeff", 48, "fitp_csc1", "S5.16", "arr:12:4"),
        (0x180, "BitpCsc0MatCoeff", 48, "bitp_csc0", "S5.16", "arr:12:4"),
        (0x1B0, "BitpCsc1MatCoeff", 48, "bitp_csc1", "S5.16", "arr:12:4"),
        (0x1E0, "CupsFilterCoeff", 40, "cups_coeff", "S10 in int16, [4][5]", "arr:20:2"),
        (0x208, [("NonFixedPatchEn", 0, 1, "ldc.non_fixed_patch", "")]),
        (0x20C, "horRegionWidth", 8, "ldc.region_width", "U14 minus 1, x 4", "arr:4:2"),
        (0x214, "verRegionHeight", 8, "ldc.region_height", "U14 minus 1, x 4", "arr:4:2"),
        (0x21C, [("SparseWarpMapWidth", 0, 14, "ldc.map_width", "points"),
                 ("SparseWarpMapHeight", 16, 14, "ldc.map_height", "points")]),
        (0x220, [("SparseWarpMapSfcPad", 0, 14, "ldc.map_pitch", "points per row")]),
        (0x224, [("FitpLutFpNorm", 0, 32, "fitp_fp_norm", "U0.32")]),
    ]
    return w


SLOT_BASE = 0x400
SLOT_SIZE = 0x240
SLOTS = 8
DESC_SIZE = SLOT_BASE + SLOTS * SLOT_SIZE   # 0x1600

SECTIONS = [HEADER, OUT, ("clear_rect", 0x140, 0x40, CLEAR[3]), TNR, FILTER]


def is_wide(item):
    return not isinstance(item[1], list)


def all_fields():
    """Yield (abs_offset, doc_name, lsb, width_bits, sv_path, note) for every field."""
    out = []
    for name, base, size, words in SECTIONS:
        for w in words:
            if is_wide(w):
                off, fname, nbytes, sv, note, kind = w
                out.append((base + off, fname, 0, nbytes * 8, name + "." + sv if not sv.startswith("[") else name + sv, note, kind))
            else:
                off, fields = w
                for (fname, lsb, width, sv, note) in fields:
                    p = name + ("" if sv.startswith("[") else ".") + sv
                    out.append((base + off, fname, lsb, width, p, note, None))
    for s in range(SLOTS):
        for w in slot_words():
            base = SLOT_BASE + s * SLOT_SIZE
            if is_wide(w):
                off, fname, nbytes, sv, note, kind = w
                out.append((base + off, "Slot%d.%s" % (s, fname), 0, nbytes * 8, "slot[%d].%s" % (s, sv), note, kind))
            else:
                off, fields = w
                for (fname, lsb, width, sv, note) in fields:
                    out.append((base + off, "Slot%d.%s" % (s, fname), lsb, width, "slot[%d].%s" % (s, sv), note, None))
    return out


def check_layout():
    used = {}
    for off, name, lsb, width, sv, note, kind in all_fields():
        for b in range(width):
            bit = off * 8 + lsb + b
            if bit in used:
                sys.exit("overlap: %s and %s at bit %d" % (name, used[bit], bit))
            used[bit] = name
    for name, base, size, words in SECTIONS:
        for w in words:
            end = w[0] + (w[2] if is_wide(w) else 4)
            if end > size:
                sys.exit("%s exceeds section %s" % (w, name))
    for w in slot_words():
        end = w[0] + (w[2] if is_wide(w) else 4)
        if end > SLOT_SIZE:
            sys.exit("slot field %s past slot size" % (w,))


def c_name(s):
    return s.replace(".", "_").upper()


REGS.sort(key=lambda r: r[0])


def gen_header():
    L = ["/* Aflao-VPP register map and job descriptor offsets.",
         " * Generated by sw/regmap.py from its layout table; edit the table, not this file. */",
         "#ifndef AFL_VPP_REGS_H", "#define AFL_VPP_REGS_H", ""]
    for off, name, acc, reset, fields, note in REGS:
        L.append("#define AFL_REG_%s 0x%03Xu /* %s, %s */" % (name, off, acc, note))
        for f, lsb, width, fn in fields:
            L.append("#define AFL_REG_%s_%s_SHIFT %du" % (name, f, lsb))
            L.append("#define AFL_REG_%s_%s_MASK 0x%Xu" % (name, f, ((1 << width) - 1) << lsb))
    L.append("")
    for code, name, note in ERROR_CODES:
        L.append("#define AFL_ERR_%s 0x%02Xu /* %s */" % (name, code, note))
    L.append("")
    L.append("#define AFL_DESC_SIZE 0x%04Xu" % DESC_SIZE)
    L.append("#define AFL_DESC_SLOT_BASE 0x%04Xu" % SLOT_BASE)
    L.append("#define AFL_DESC_SLOT_SIZE 0x%04Xu" % SLOT_SIZE)
    L.append("")
    for name, base, size, words in SECTIONS:
        L.append("/* %s section at 0x%03X */" % (name, base))
        for w in words:
            if is_wide(w):
                off, fname, nbytes, sv, note, kind = w
                L.append("#define AFL_DESC_%s_%s 0x%04Xu /* %d bytes, %s */" % (name.upper(), c_name(fname), base + off, nbytes, note))
            else:
                off, fields = w
                for (fname, lsb, width, sv, note) in fields:
                    L.append("#define AFL_DESC_%s_%s 0x%04Xu" % (name.upper(), c_name(fname), base + off))
                    L.append("#define AFL_DESC_%s_%s_SHIFT %du" % (name.upper(), c_name(fname), lsb))
                    L.append("#define AFL_DESC_%s_%s_MASK 0x%Xu" % (name.upper(), c_name(fname), ((1 << width) - 1) << lsb if width < 32 else 0xFFFFFFFF))
    L.append("/* slot fields: add AFL_DESC_SLOT_BASE + slot * AFL_DESC_SLOT_SIZE */")
    for w in slot_words():
        if is_wide(w):
            off, fname, nbytes, sv, note, kind = w
            L.append("#define AFL_DESC_SLOT_%s 0x%03Xu /* %d bytes, %s */" % (c_name(fname), off, nbytes, note))
        else:
            off, fields = w
            for (fname, lsb, width, sv, note) in fields:
                L.append("#define AFL_DESC_SLOT_%s 0x%03Xu" % (c_name(fname), off))
                L.append("#define AFL_DESC_SLOT_%s_SHIFT %du" % (c_name(fname), lsb))
                L.append("#define AFL_DESC_SLOT_%s_MASK 0x%Xu" % (c_name(fname), ((1 << width) - 1) << lsb if width < 32 else 0xFFFFFFFF))
    L += ["", "#endif", ""]
    return "\n".join(L)


def rst_table(header, rows):
    widths = [max(len(str(r[i])) for r in rows + [header]) for i in range(len(header))]
    sep = "  ".join("=" * w for w in widths)
    out = [sep, "  ".join(str(h).ljust(w) for h, w in zip(header, widths)).rstrip(), sep]
    for r in rows:
        out.append("  ".join(str(c).ljust(w) for c, w in zip(r, widths)).rstrip())
    out.append(sep)
    return "\n".join(out)


def bits(lsb, width):
    return "%d" % lsb if width == 1 else "%d:%d" % (lsb + width - 1, lsb)


def gen_rst():
    L = [".. Generated by sw/regmap.py from its layout table; edit the table, not this file.", ""]
    L += ["Register fields", "---------------", ""]
    rows = []
    for off, name, acc, reset, fields, note in REGS:
        rst = "build" if reset is None else "0x%X" % reset
        first = True
        for f, lsb, width, fn in fields:
            rows.append(("0x%03X" % off if first else "", name if first else "", acc if first else "",
                         rst if first else "", f, bits(lsb, width), fn or "-"))
            first = False
    L.append(rst_table(("offset", "register", "access", "reset", "field", "bits", "meaning"), rows))
    L += ["", "Error codes", "-----------", ""]
    L.append(rst_table(("code", "name", "meaning"), [("0x%02X" % c, n, t) for c, n, t in ERROR_CODES]))
    L += ["", "Descriptor fields", "-----------------", ""]
    for name, base, size, words in SECTIONS:
        rows = []
        for w in words:
            if is_wide(w):
                off, fname, nbytes, sv, note, kind = w
                rows.append(("0x%03X" % (base + off), "%d bytes" % nbytes, fname, note or "-"))
            else:
                off, fields = w
                for (fname, lsb, width, sv, note) in fields:
                    rows.append(("0x%03X" % (base + off), bits(lsb, width), fname, note or "-"))
        L += ["Section ``%s`` (0x%03X, %d bytes)" % (name, base, size), "", rst_table(("offset", "bits", "field", "notes"), rows), ""]
    rows = []
    for w in slot_words():
        if is_wide(w):
            off, fname, nbytes, sv, note, kind = w
            rows.append(("0x%03X" % off, "%d bytes" % nbytes, fname, note or "-"))
        else:
            off, fields = w
            for (fname, lsb, width, sv, note) in fields:
                rows.append(("0x%03X" % off, bits(lsb, width), fname, note or "-"))
    L += ["Slot section (slot s at 0x%03X + s x 0x%03X, %d bytes each)" % (SLOT_BASE, SLOT_SIZE, SLOT_SIZE), "",
          rst_table(("offset", "bits", "field", "notes"), rows), ""]
    return "\n".join(L)


def sv_ident(s):
    return s.replace(".", "_").replace("[", "_").replace("]", "").upper()


def gen_tb_pkg():
    L = ["// Register and descriptor offsets for the testbench.",
         "// Generated by sw/regmap.py from its layout table; edit the table, not this file.",
         "package afl_regmap_pkg;", ""]
    for off, name, acc, reset, fields, note in REGS:
        L.append("  localparam int unsigned REG_%s = 'h%03x;" % (name, off))
        for f, lsb, width, fn in fields:
            L.append("  localparam int unsigned REG_%s_%s_LSB = %d;" % (name, f, lsb))
            L.append("  localparam int unsigned REG_%s_%s_WIDTH = %d;" % (name, f, width))
    for code, name, note in ERROR_CODES:
        L.append("  localparam int unsigned ERR_%s = 'h%02x;" % (name, code))
    L.append("  localparam int unsigned DESC_SIZE = 'h%x;" % DESC_SIZE)
    L.append("  localparam int unsigned DESC_SLOT_BASE = 'h%x;" % SLOT_BASE)
    L.append("  localparam int unsigned DESC_SLOT_SIZE = 'h%x;" % SLOT_SIZE)
    L.append("")
    L.append("  // Byte offset, bit position and width of every field; slot fields relative to the slot")
    for name, base, size, words in SECTIONS:
        for w in words:
            if is_wide(w):
                off, fname, nbytes, sv, note, kind = w
                L.append("  localparam int unsigned D_%s_%s = 'h%03x;  // %d bytes" % (name.upper(), c_name(fname), base + off, nbytes))
            else:
                off, fields = w
                for (fname, lsb, width, sv, note) in fields:
                    n = "D_%s_%s" % (name.upper(), c_name(fname))
                    L.append("  localparam int unsigned %s = 'h%03x;" % (n, base + off))
                    L.append("  localparam int unsigned %s_LSB = %d;" % (n, lsb))
                    L.append("  localparam int unsigned %s_WIDTH = %d;" % (n, width))
    for w in slot_words():
        if is_wide(w):
            off, fname, nbytes, sv, note, kind = w
            L.append("  localparam int unsigned D_SLOT_%s = 'h%03x;  // %d bytes" % (c_name(fname), off, nbytes))
        else:
            off, fields = w
            for (fname, lsb, width, sv, note) in fields:
                n = "D_SLOT_%s" % c_name(fname)
                L.append("  localparam int unsigned %s = 'h%03x;" % (n, off))
                L.append("  localparam int unsigned %s_LSB = %d;" % (n, lsb))
                L.append("  localparam int unsigned %s_WIDTH = %d;" % (n, width))
    L += ["", "endpackage", ""]
    return "\n".join(L)


def gen_layout_test():
    """A testbench that writes each field through the table's offsets and reads it back through afl_pkg."""
    L = ["// Checks afl_pkg::afl_desc_t against the descriptor table, field by field.",
         "// Generated by sw/regmap.py from its layout table; edit the table, not this file.",
         "module tb_afl_desc_layout;",
         "  import afl_pkg::*;", "",
         "  logic [DESC_BITS-1:0] image;",
         "  afl_desc_t desc;",
         "  int errors;", "",
         "  task automatic put(input int unsigned byte_offset, input int unsigned lsb, input int unsigned width,",
         "                     input logic [511:0] value);",
         "    for (int unsigned i = 0; i < width; i++) image[byte_offset * 8 + lsb + i] = value[i];",
         "  endtask", "",
         "  initial begin",
         "    logic [511:0] value;",
         "    errors = 0;"]
    seed = 1
    for off, name, lsb, width, sv, note, kind in all_fields():
        seed = (seed * 1103515245 + 12345) & 0x7FFFFFFF
        L.append("    image = '0;")
        L.append("    value = {16{32'h%08x}};" % seed)
        L.append("    put('h%x, %d, %d, value);" % (off, lsb, width))
        L.append("    desc = afl_desc_t'(image);")
        L.append("    if (%d'(desc.%s) !== value[%d:0]) begin" % (width, sv, width - 1))
        L.append("      $error(\"field %s (%s) misplaced\");" % (name, sv))
        L.append("      errors++;")
        L.append("    end")
    L += ["    if (errors == 0) $display(\"PASS\");",
          "    $finish;",
          "  end", "", "endmodule", ""]
    return "\n".join(L)


def main():
    check_layout()
    outputs = {
        "sw/afl_vpp_regs.h": gen_header(),
        "doc/regmap_tables.rst.inc": gen_rst(),
        "dv/env/afl_regmap_pkg.sv": gen_tb_pkg(),
        "dv/unit/pkg/tb_afl_desc_layout.sv": gen_layout_test(),
    }
    for rel, text in outputs.items():
        path = os.path.join(ROOT, rel)
        os.makedirs(os.path.dirname(path), exist_ok=True)
        with open(path, "w") as f:
            f.write(text)
    print("descriptor %d bytes, %d fields" % (DESC_SIZE, len(all_fields())))


if __name__ == "__main__":
    main()
