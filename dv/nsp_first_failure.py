"""Stop a cocotb regression at its first failure"""

from cocotb.regression import RegressionManager

# cocotb 2.0 has no option to end a regression at its first failing test, so wrap its scoring
# step and exclude the tests still queued once one has failed. The mutant runner loads this
# module, where the first failing case decides the verdict and the later tests check nothing.
score_test = RegressionManager._score_test


def score_and_stop(self, *arguments):
    score_test(self, *arguments)
    if self.failures:
        self._included = [False] * len(self._included)


RegressionManager._score_test = score_and_stop
