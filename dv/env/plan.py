from model.descriptor import Descriptor

PLACEHOLDER_AMPLITUDE = 1  # non-zero marker for slots whose amplitude is still unknown


class SearchPlan:
    """Settings a search job may show on the DAC port, for the tone tracker.

    Labels are (step, attenuation). From a step the job may go on to the next step, or
    return to the start of the segment at the same or a lower level.
    """

    def __init__(self, descriptor: Descriptor, build, amplitude=None):
        self.descriptor = descriptor
        self.build = build
        self.amplitude = amplitude
        self.slots = descriptor.slots(build)

    def settings(self, step, attenuation):
        amplitude = self.amplitude if self.amplitude is not None else PLACEHOLDER_AMPLITUDE
        return {slot: (self.descriptor.word(position, step), amplitude, attenuation) for position, slot in enumerate(self.slots)}

    def relabel(self, label):
        return label

    def successors(self, label):
        points = self.descriptor.points
        if label is None or label == "silence":
            options = [(0, 0)]
        else:
            step, attenuation = label
            first = step - step % 16
            options = []
            if step + 1 < points:
                options += [(step + 1, attenuation), (step + 1, 0)]
            options += [(first, min(attenuation + 1, 3)), (first, attenuation)]
            # the level may change a few beats before the word does
            options += [(step, min(attenuation + 1, 3)), (step, 0)]
        seen = []
        for option in options:
            if option not in seen:
                seen.append(option)
        return [(option, self.settings(*option)) for option in seen]
