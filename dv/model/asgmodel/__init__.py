from . import rcache, ram_map
from .engine import (ABORTED, BUS_ERROR, DONE, PROT_ERROR, Engine, Job, Record)
from .job import JobResult, run_job
from .memory import Memory
from .params import (Build, Params, is_stripe, job_passes, refuse_mask, stripe_passes,
                     validate)
from .secded import Inject

__all__ = ['ABORTED', 'BUS_ERROR', 'Build', 'DONE', 'Engine', 'Inject', 'Job',
           'JobResult', 'Memory', 'PROT_ERROR', 'Params', 'Record', 'is_stripe', 'job_passes',
           'refuse_mask', 'run_job', 'stripe_passes', 'validate']
