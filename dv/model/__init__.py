"""Transaction-level reference model of the readout subsystem."""

from .build import Build, LARGE, SMALL, build_for
