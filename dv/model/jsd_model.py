from jsd_desc import (BUDGET_UNBOUNDED, QAM_BITS, QAM_CODE, QAM_ORDER, Descriptor, bad_reasons,
                      decode_descriptor, is_bad, pam_levels, qam_bits)
from jsd_job import (IRQ_DONE, IRQ_ERROR, IRQ_SINGULAR, STAT_ABORTED, STAT_BAD_DESC, STAT_BUS_ERR,
                     STAT_DONE, STAT_SINGULAR, JobResult, VectorResult, hard_record, job_inputs,
                     llr_record, run_job, sample_word, stream_consume, stream_input_beats,
                     stream_input_places, stream_output_beats, vector_record, word_sample)
from jsd_qr import (METRIC_MAX, QrBoundError, QrResult, clip_metric, matrix_exponent, q_h_y,
                    reciprocal, residual_cost, rnd, sat, sorted_qr)
from jsd_search import LevelState, SearchResult, Visit, gray, search, symbol_index, zigzag

__all__ = [
    "BUDGET_UNBOUNDED", "QAM_BITS", "QAM_CODE", "QAM_ORDER", "Descriptor", "bad_reasons",
    "decode_descriptor", "is_bad", "pam_levels", "qam_bits",
    "IRQ_DONE", "IRQ_ERROR", "IRQ_SINGULAR", "STAT_ABORTED", "STAT_BAD_DESC", "STAT_BUS_ERR",
    "STAT_DONE", "STAT_SINGULAR", "JobResult", "VectorResult", "hard_record", "job_inputs",
    "llr_record", "run_job", "sample_word", "stream_consume", "stream_input_beats",
    "stream_input_places", "stream_output_beats", "vector_record", "word_sample",
    "METRIC_MAX", "QrBoundError", "QrResult", "clip_metric", "matrix_exponent", "q_h_y",
    "reciprocal", "residual_cost", "rnd", "sat", "sorted_qr",
    "LevelState", "SearchResult", "Visit", "gray", "search", "symbol_index", "zigzag",
]
